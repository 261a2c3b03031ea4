// Follows one freely picked item through a first-in first-out store and checks that it leaves once, in order.
module lao_fv_tracker #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             track_pick,  // free input, follow this push

    output logic [COUNT_W-1:0] ref_count,
    output logic               tracking,
    output logic [  WIDTH-1:0] tracked_data,
    output logic [COUNT_W-1:0] ahead
);

  // REFERENCE COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) ref_count <= '0;
    else ref_count <= ref_count + COUNT_W'(push) - COUNT_W'(pop);
  end

  // TRACKED ITEM
  // The items ahead of the tracked one are counted down by the pops, so it must be the item popped
  // when none is left ahead. Only the first picked push after a reset is followed.
  logic               tracked_out;
  logic [COUNT_W-1:0] ahead_at_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking    <= 1'b0;
      tracked_out <= 1'b0;
    end else begin
      if (tracking && pop) begin
        if (ahead == '0) begin
          tracking    <= 1'b0;
          tracked_out <= 1'b1;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
      if (!tracking && !tracked_out && push && track_pick) begin
        tracking      <= 1'b1;
        tracked_data  <= push_data;
        ahead         <= ref_count - COUNT_W'(pop);
        ahead_at_push <= ref_count - COUNT_W'(pop);
      end
    end
  end

  // EXACTLY ONCE, IN ORDER
  a_tracked_held :
  assert property (@(posedge clk) !rst_n || !tracking || ahead < ref_count);

  a_tracked_leaves_in_order :
  assert property (@(posedge clk)
      !rst_n || !tracking || !pop || ahead != '0 || pop_data == tracked_data);

  // REACHABILITY
  c_tracked_through_full :
  cover property (@(posedge clk)
      rst_n && tracking && pop && ahead == '0 && ahead_at_push == COUNT_W'(DEPTH - 1));

endmodule
