// Attaches the acquisition engine's checker.
bind lao_acq lao_acq_chk #(
    .NUM_ENGINES(NUM_ENGINES)
) u_acq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rst_n_unit       (rst_n_q),
    .req_valid        (ctl.req_valid),
    .req_ready        (ctl.req_ready),
    .req              (ctl.req),
    .cancel_valid     (ctl.cancel_valid),
    .cancel_ready     (ctl.cancel_ready),
    .cancel_chan      (ctl.cancel_chan),
    .cancel_tag       (ctl.cancel_tag),
    .ack_valid        (ctl.ack_valid),
    .ack_chan         (ctl.ack_chan),
    .res_valid        (ctl.res_valid),
    .res_ready        (ctl.res_ready),
    .res              (ctl.res),
    .busy             (ctl.busy),
    .code_req_valid   (code.req_valid),
    .code_req_ready   (code.req_ready),
    .code_req_chan    (code.req_chan),
    .code_req_code    (code.req_code),
    .code_req_sec     (code.req_sec),
    .code_req_word    (code.req_word),
    .code_rsp_valid   (code.rsp_valid),
    .reads_outstanding(reads_outstanding),
    .capture_start    (capture_start),
    .capture_time     (capture_time),
    .search_start     (search_start),
    .mul_issue        (u_search.mul_go),
    .mul_done         (u_search.mul_done)
);
