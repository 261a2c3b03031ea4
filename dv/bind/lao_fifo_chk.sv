// Assertions on every lao_fifo instance.
module lao_fifo_chk #(
  parameter  int unsigned DEPTH   = 4,
  parameter  int unsigned WIDTH   = 8,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
  input logic               clk,
  input logic               rst_n,
  input logic               in_valid,
  input logic               in_ready,
  input logic [  WIDTH-1:0] in_data,
  input logic               out_valid,
  input logic               out_ready,
  input logic [  WIDTH-1:0] out_data,
  input logic [COUNT_W-1:0] count
);

  logic settled;  // out of reset for a cycle, so $past sees post-reset state
  bit   primed;  // a clock edge has passed

  // The guards sit in the antecedents because disable iff reads current values, which already
  // hold this edge's update.
  always_ff @(posedge clk) begin
    settled <= rst_n;
    primed  <= 1'b1;
  end

  // CHECKER START
  // A unit's registered reset holds any value until the port reset has passed through it, so the
  // checks start only once the FIFO has been reset.
  bit   reset_seen = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!checking) count <= COUNT_W'(DEPTH));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!checking) push |-> count < COUNT_W'(DEPTH));

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!checking) count < COUNT_W'(DEPTH) |-> in_ready);

  a_valid_only_with_words :
  assert property (@(posedge clk) disable iff (!checking) out_valid |-> count != '0);

  a_count_follows_push_pop :
  assert property (@(posedge clk) disable iff (!checking) settled |-> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  a_empty_after_reset :
  assert property (@(posedge clk) primed && reset_seen && !$past(rst_n) |-> count == '0 && !out_valid);

  // ORDER
  // A queue beside the FIFO checks that words leave in the order they came, unchanged.
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk) begin
    if (!checking) begin
      expected.delete();
    end else begin
      if (pop) begin
        a_pop_known : assert (expected.size() != 0);
        if (expected.size() != 0) begin
          a_order :
          assert (out_data == expected[0])
          else $error("FIFO word %h left, %h expected", out_data, expected[0]);
          void'(expected.pop_front());
        end
      end
      if (push) expected.push_back(in_data);
    end
  end

endmodule
