// Attaches the loop processor checkers.
bind lao_trk lao_trk_chk #(
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_trk_chk (
  .clk       (clk),
  .rst_n     (rst_n && rst_n_q),
  .dump_valid(dump_in.valid),
  .dump_ready(dump_in.ready),
  .dump_chan (dump_in.dump.chan),
  .dump_gen  (dump_in.dump.gen),
  .head_valid(head_valid),
  .head_chan (head.chan),
  .head_gen  (head.gen),
  .pop       (head_pop),
  .upd_valid (upd_out.valid),
  .upd_chan  (upd_out.upd.chan),
  .upd_gen   (upd_out.upd.gen),
  .occupancy (occupancy),
  .overflow  (overflow)
);

bind lao_trk_cordic lao_trk_cordic_chk #(
  .MAG_W(MAG_W)
) u_cordic_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .out_valid(out_valid),
  .out_mag  (out_mag)
);

bind lao_trk_core lao_trk_disc_chk #(
  .MAG_W   (MAG_W),
  .NUM_MAGS(NUM_CORDIC_OPS)
) u_disc_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .read (disc_step[0]),
  .mag  (mag)
);
