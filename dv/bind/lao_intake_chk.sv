// Assertions on the intake FIFO handshake, overrun counter and histogram sequence.
module lao_intake_chk #(
  parameter int unsigned FIFO_DEPTH = 4
) (
  input logic        clk,
  input logic        rst_n_unit,
  input logic        ready,
  input logic        valid,
  input logic        rq_valid,
  input logic        drop,
  input logic [ 2:0] fifo_count,
  input logic        overrun,
  input logic [31:0] overrun_count,
  input logic        overrun_clear,
  input logic        hist_done,
  input logic [31:0] hist_seq
);

  // CHECKER RESET
  // The unit's flops take their reset from a registered copy of rst_n, which changes at the
  // clock edge. A copy taken at the falling edge holds, across each rising edge, the value that
  // the flops see there, so the checks and their history pause exactly while the unit is reset.
  // The unit keeps running for two cycles after the port falls, and so do the checks. Nothing is
  // checked before the first reset, because the reset stages start from any value.
  logic rst_n_seen;
  bit   reset_done = 1'b0;
  logic rst_n;

  always @(negedge clk) begin
    rst_n_seen <= rst_n_unit;
    if (!rst_n_unit) reset_done <= 1'b1;
  end

  assign rst_n = rst_n_seen && reset_done;

  logic settled;

  // The guards sit in the antecedents because disable iff reads current values, which already
  // hold this edge's update.
  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  // SEQUENCER HANDSHAKE
  // The head sample is offered exactly while the FIFO holds one, and leaves only with ready.
  a_valid_when_held :
  assert property (@(posedge clk) !rst_n || valid == (fifo_count != '0));
  a_hold_without_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && valid && !ready && !rq_valid |=> !rst_n || fifo_count == $past(fifo_count));

  // OVERRUN RULES
  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop |-> rq_valid && fifo_count == 3'(FIFO_DEPTH));

  a_write_when_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rq_valid && fifo_count < 3'(FIFO_DEPTH) |-> !drop);

  a_drop_sets_flag :
  assert property (@(posedge clk) disable iff (!rst_n) drop |=> overrun && overrun_count != '0);

  a_overrun_flag_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
      overrun
  ) && !$past(
      overrun_clear
  ) |-> overrun);

  a_overrun_count_sets_flag :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_count != '0 |-> overrun);

  a_overrun_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !$past(
      overrun_clear
  ) |-> overrun_count == $past(
      overrun_count
  ) + 32'($past(
      drop
  ) && $past(
      overrun_count
  ) != '1));

  a_clear_restarts_count :
  assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
      overrun_clear
  ) |-> overrun_count == 32'($past(
      drop
  )) && overrun == $past(
      drop
  ));

  // HISTOGRAM SEQUENCE
  a_hist_seq_steps_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> hist_seq == $past(
      hist_seq
  ) + 32'(hist_done));

  a_hist_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) hist_done |=> !hist_done);

endmodule
