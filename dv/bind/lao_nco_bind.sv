// Attaches the NCO checker.
bind lao_nco lao_nco_chk #(
    .NUM_ENGINES(NUM_ENGINES)
) u_nco_chk (
    .clk       (clk),
    .rst_n_port(rst_n),
    .rst_n_unit(rst_n_q),
    .take      (smp_in.valid && smp_in.ready),
    .ready     (smp_in.ready),
    .seq_valid (seq_valid),
    .seq_slot  (seq_slot),
    .req_slot  (req_place.slot),
    .upd_slot  (upd_place.slot),
    .meas_slot (meas_place.slot),
    .slot      (slot_out.slot),
    .tick      (slot_out.tick),
    .cfg       (slot_out.cfg),
    .req_valid (ctl.req_valid),
    .req_ready (ctl.req_ready),
    .req_accept(req_accept),
    .rsp_valid (ctl.rsp_valid)
);
