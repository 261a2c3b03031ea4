// Attaches the blanker checker.
bind lao_ifm_blank lao_ifm_blank_chk #(
    .LOOKAHEAD(LOOKAHEAD)
) u_blank_chk (
    .clk            (clk),
    .rst_n_unit     (rst_n_q),
    .up_valid       (up.valid),
    .up_apply       (up.tags.apply),
    .staged_pre     (staged_cfg.pre),
    .shift          (in_valid),
    .line_full      (line_full),
    .out_valid1     (out_valid1),
    .out_apply1     (out_tags1.apply),
    .blank_now      (blank_now),
    .duty_count     (duty_count),
    .duty_max       (duty_max),
    .down_valid     (down_valid),
    .down_data      (down_data),
    .down_tags      (down_tags),
    .down_engaged   (down.engaged),
    .down_reset_down(down.reset_down)
);
