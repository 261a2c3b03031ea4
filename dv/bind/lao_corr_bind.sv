bind lao_corr lao_corr_chk #(
  .NUM_ENGINES(NUM_ENGINES)
) u_corr_chk (
  .clk       (clk),
  .rst_n_unit(rst_n_q),
  .slot      (slot_in.slot),
  .tick      (slot_in.tick),
  .dump_valid(dump_out.valid),
  .dump_ready(dump_out.ready),
  .dump      (dump_out.dump),
  .buf_full  (buf_full),
  .buf_write (buf_write),
  .buf_take  (buf_take)
);
