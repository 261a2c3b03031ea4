// Command, channel state and parameter class cross, sampled at each evaluation.
module lao_ctl_cov
  import lao_pkg::*;
#(
    parameter int unsigned NUM_CH = 24
) (
    input logic clk,
    input logic rst_n,
    input logic visit,  // the evaluator takes a channel's queue head
    input logic [CHAN_W-1:0] visit_chan,
    input lao_ctl_pkg::chan_view_t [NUM_CH-1:0] view,
    input logic decide,
    input logic [CHAN_W-1:0] decide_chan,
    input logic [OP_W-1:0] op,
    input logic reserved,
    input logic range_ok
);

  typedef enum logic [1:0] {
    CLASS_LEGAL    = 2'd0,
    CLASS_RESERVED = 2'd1,
    CLASS_RANGE    = 2'd2
  } class_e;

  // The state that counts is the one the command found when it was first taken, before an
  // acquisition in flight was ended.
  logic [NUM_CH-1:0]      taken;
  logic [NUM_CH-1:0][1:0] taken_state;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else begin
      if (visit && !taken[visit_chan]) begin
        taken[visit_chan]       <= 1'b1;
        taken_state[visit_chan] <= view[visit_chan].state;
      end
      if (decide) taken[decide_chan] <= 1'b0;
    end
  end

  logic   [OP_W-1:0] sample_op;
  logic   [     1:0] sample_state;
  class_e            sample_class;

  covergroup cg_command;
    cp_op: coverpoint sample_op {
      bins acquire = {OP_ACQUIRE};
      bins track_joint = {OP_TRACK_JOINT};
      bins track_e5a = {OP_TRACK_E5A};
      bins track_e5b = {OP_TRACK_E5B};
      bins retune = {OP_RETUNE};
      bins op_release = {OP_RELEASE};
    }
    cp_state: coverpoint sample_state {
      bins idle = {ST_IDLE};
      bins acquiring = {ST_ACQUIRING};
      bins pull_in = {ST_PULL_IN};
      bins tracking = {ST_TRACKING};
    }
    cp_class: coverpoint sample_class {
      bins legal = {CLASS_LEGAL}; bins reserved = {CLASS_RESERVED}; bins range = {CLASS_RANGE};
    }
    cx_command: cross cp_op, cp_state, cp_class{
      // A release has no parameter checks, so it has no out-of-range class.
      ignore_bins release_range = binsof (cp_op.op_release) && binsof (cp_class.range);
    }
  endgroup

  cg_command cover_command = new();

  always @(posedge clk) begin
    if (rst_n && decide && op >= OP_ACQUIRE && op <= OP_RELEASE) begin
      sample_op    = op;
      sample_state = taken[decide_chan] ? taken_state[decide_chan] : view[decide_chan].state;
      if (reserved) sample_class = CLASS_RESERVED;
      else if (op != OP_RELEASE && !range_ok) sample_class = CLASS_RANGE;
      else sample_class = CLASS_LEGAL;
      cover_command.sample();
    end
  end

endmodule
