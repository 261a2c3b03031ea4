// Attaches the NCO checker.
bind lao_nco lao_nco_chk #(
    .NUM_ENGINES(NUM_ENGINES)
) u_nco_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .pop       (smp_in.pop),
    .slot      (slot_out.slot),
    .tick      (slot_out.tick),
    .cfg       (slot_out.cfg),
    .req_valid (ctl.req_valid),
    .req_ready (ctl.req_ready),
    .req_accept(req_accept),
    .rsp_valid (ctl.rsp_valid)
);
