// Attaches the control unit's checker and coverage.
bind lao_ctl lao_ctl_chk #(
    .NUM_CH(NUM_CH)
) u_ctl_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .awvalid       (axil.awvalid),
    .awready       (axil.awready),
    .wready        (axil.wready),
    .arvalid       (axil.arvalid),
    .arready       (axil.arready),
    .bvalid        (axil.bvalid),
    .bready        (axil.bready),
    .bresp         (axil.bresp),
    .rvalid        (axil.rvalid),
    .rready        (axil.rready),
    .rdata         (axil.rdata),
    .rresp         (axil.rresp),
    .tvalid        (axis.tvalid),
    .tready        (axis.tready),
    .tdata         (axis.tdata),
    .tlast         (axis.tlast),
    .req_valid     (nco.req_valid),
    .req_ready     (nco.req_ready),
    .req           (nco.req),
    .rsp_valid     (nco.rsp_valid),
    .rsp           (nco.rsp),
    .commit_valid  (nco.commit_valid),
    .commit        (nco.commit),
    .queue_pop     (queue_pop),
    .queue_pop_chan(queue_pop_chan),
    .queue_count   (queue_count),
    .cpl_hit       (u_eval.cpl_hit),
    .cpl_valid     (cpl_valid),
    .cpl_take      (cpl_take),
    .cpl           (cpl),
    .status_pick   (u_rec.source == 3'd2),
    .status_fits   (u_rec.fits),
    .view          (view),
    .eval_cur      (u_eval.cur),
    .ev_state      (u_eval.ev_state),
    .rsp_kind      (u_eval.rsp_kind),
    .visit         (u_eval.queue_visit),
    .visit_chan    (u_eval.pick_cmd_chan),
    .code_idle     (code_ctl.code_idle[NUM_CH-1:0]),
    .code_busy     (code_ctl.code_busy[NUM_CH-1:0])
);

bind lao_ctl lao_ctl_cov #(
    .NUM_CH(NUM_CH)
) u_ctl_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .visit      (u_eval.queue_visit),
    .visit_chan (u_eval.pick_cmd_chan),
    .view       (view),
    .decide     (queue_pop),
    .decide_chan(queue_pop_chan),
    .op         (u_eval.entry_q.op),
    .reserved   (u_eval.reserved),
    .range_ok   (u_eval.range_ok)
);
