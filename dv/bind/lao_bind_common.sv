// Attaches the checkers of the common wrappers and the intake.
bind lao_fifo lao_fifo_chk #(
  .DEPTH(DEPTH),
  .WIDTH(WIDTH)
) u_fifo_chk (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_ready (in_ready),
  .in_data  (in_data),
  .out_valid(out_valid),
  .out_ready(out_ready),
  .out_data (out_data),
  .count    (count)
);

bind lao_intake lao_intake_chk #(
  .FIFO_DEPTH(FIFO_DEPTH)
) u_intake_chk (
  .clk          (clk),
  .rst_n_unit   (rst_n_q),
  .ready        (smp_out.ready),
  .valid        (smp_out.valid),
  .rq_valid     (rq_valid),
  .drop         (drop),
  .fifo_count   (fifo_count),
  .overrun      (csr.overrun),
  .overrun_count(csr.overrun_count),
  .overrun_clear(csr.overrun_clear),
  .hist_done    (csr.hist_done),
  .hist_seq     (csr.hist_seq)
);
