// Free stand-in for the range checks in the evaluator proof: any verdict after any delay.
module lao_ctl_check
  import lao_pkg::*;
  import lao_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                  in_valid,
    input cmd_t                                  entry,
    input shadow_t                               shadow,
    input logic                                  running,
    input logic    [    LEN_W-1:0]               live_len,
    input logic    [NUM_CODES-1:0][SECLEN_W-1:0] live_sec_len,
    input logic    [   RATE_W-1:0]               live_rate,
    input logic    [   TIME_W-1:0]               time_now,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic out_valid,
    output logic range_ok
);

  // The harness drives the receiver time freely in every cycle, so two of its bits serve as a
  // free verdict.
  assign out_valid = time_now[0];
  assign range_ok  = time_now[1];

endmodule
