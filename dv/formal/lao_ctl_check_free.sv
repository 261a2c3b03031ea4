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
  // free verdict and its delay. As in the checks themselves, each check gives one verdict, which
  // holds until the next one; the evaluator relies on that when it registers the action of its
  // decision.
  logic pending;
  logic held;

  always_ff @(posedge clk) begin
    if (!rst_n) pending <= 1'b0;
    else if (in_valid) pending <= 1'b1;
    else if (out_valid) pending <= 1'b0;
    held <= range_ok;
  end

  assign out_valid = pending && time_now[0];
  assign range_ok  = out_valid ? time_now[1] : held;

endmodule
