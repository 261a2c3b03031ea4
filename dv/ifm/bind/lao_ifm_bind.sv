// Attaches the front end's checkers.

// The checkers of the notch stage and the blanker carry their own bind lines, so that a unit
// testbench that reads one of them binds it too. This file binds the rest.
bind lao_ifm_top lao_ifm_top_chk #(
    .NUM_NOTCH(NUM_NOTCH),
    .LOOKAHEAD(LOOKAHEAD)
) u_top_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_strobe      (in_strobe),
    .out_valid      (out_valid),
    .out_i          (out_i),
    .out_q          (out_q),
    .out_strobe     (out_strobe),
    .awvalid        (s_axil_awvalid),
    .awready        (s_axil_awready),
    .awaddr         (s_axil_awaddr),
    .wvalid         (s_axil_wvalid),
    .wready         (s_axil_wready),
    .wdata          (s_axil_wdata),
    .wstrb          (s_axil_wstrb),
    .bvalid         (s_axil_bvalid),
    .bready         (s_axil_bready),
    .bresp          (s_axil_bresp),
    .arvalid        (s_axil_arvalid),
    .arready        (s_axil_arready),
    .araddr         (s_axil_araddr),
    .rvalid         (s_axil_rvalid),
    .rready         (s_axil_rready),
    .rdata          (s_axil_rdata),
    .rresp          (s_axil_rresp),
    .irq            (irq),
    .apply_go       (apply_go),
    .command_go     (command_go),
    .apply_done     (apply_done),
    .command_done   (command_done),
    .apply_pending  (u_regs.apply_pending),
    .command_pending(u_regs.command_pending),
    .staged_cfg     (staged_cfg),
    .staged_cmd     (staged_cmd),
    .first_valid    (hop[0].valid),
    .first_tags     (hop[0].tags),
    .last_valid     (hop[NUM_NOTCH+1].valid),
    .last_data      (hop[NUM_NOTCH+1].data),
    .engaged        (engaged),
    .zero_re        (zero_re),
    .zero_im        (zero_im),
    .sticky         (u_regs.sticky),
    .irq_status     (u_regs.irq_status),
    .overrun_count  (u_regs.overrun_count)
);

// SETTINGS SWITCHED BY THE APPLY TAG
bind lao_ifm_in lao_ifm_switch_chk #(
    .WIDTH(5)
) u_switch_chk (
    .clk       (clk),
    .rst_n_unit(unit_rst_n),
    .valid     (s1_valid),
    .apply     (s1_apply),
    .staged    (staged_stat_shift),
    .active    (stat_shift)
);

bind lao_ifm_notch lao_ifm_switch_chk #(
    .WIDTH($bits(staged_cfg))
) u_switch_chk (
    .clk       (clk),
    .rst_n_unit(rst_n_q),
    .valid     (up.valid),
    .apply     (up.tags.apply),
    .staged    (staged_cfg),
    .active    (cfg_q)
);

// The blanker takes its detection settings as the tagged sample enters and its duty settings as
// it leaves the delay line.
bind lao_ifm_blank lao_ifm_switch_chk #(
    .WIDTH(43)
) u_detect_switch_chk (
    .clk       (clk),
    .rst_n_unit(rst_n_q),
    .valid     (up.valid),
    .apply     (up.tags.apply),
    .staged    ({staged_cfg.enable, staged_cfg.fixed, staged_cfg.floor_shift, staged_cfg.ratio,
                 staged_cfg.thr, staged_cfg.post}),
    .active    ({detect_enable, detect_fixed, detect_floor_shift, detect_ratio, detect_thr,
                 detect_post})
);

bind lao_ifm_blank lao_ifm_switch_chk #(
    .WIDTH(22)
) u_duty_switch_chk (
    .clk       (clk),
    .rst_n_unit(rst_n_q),
    .valid     (in_valid && line_full),
    .apply     (line_tags[LOOKAHEAD-1].apply),
    .staged    ({staged_cfg.duty_shift, staged_cfg.duty_max}),
    .active    ({duty_shift, duty_max})
);

bind lao_ifm_out lao_ifm_switch_chk #(
    .WIDTH($bits(staged_cfg))
) u_switch_chk (
    .clk       (clk),
    .rst_n_unit(unit_rst_n),
    .valid     (up.valid),
    .apply     (up.tags.apply),
    .staged    (staged_cfg),
    .active    (active)
);

// CASCADE HOPS
bind lao_ifm_notch lao_ifm_cascade_chk u_cascade_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .up_valid    (up.valid),
    .up_tags     (up.tags),
    .up_engaged  (up.engaged),
    .down_valid  (down.valid),
    .down_tags   (down.tags),
    .down_engaged(down.engaged),
    .down_reset  (down.reset_down)
);
