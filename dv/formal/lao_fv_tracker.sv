// Follows one freely picked item through a first-in first-out store and checks that it leaves once, in order.
module lao_fv_tracker #(
    parameter int unsigned WIDTH        = 8,
    parameter int unsigned DEPTH        = 4,
    parameter int unsigned COUNT_W      = $clog2(DEPTH + 1),
    parameter int unsigned NUM_CH       = 1,
    parameter int unsigned CHAN_W       = 1,
    parameter int unsigned READ_LATENCY = 0  // cycles from a head read to its data, 0 or 1
) (
    input logic clk,
    input logic rst_n,

    input logic              push,
    input logic [CHAN_W-1:0] push_chan,
    input logic [ WIDTH-1:0] push_data,
    input logic              pop,         // taken from a channel that holds an item
    input logic [CHAN_W-1:0] pop_chan,
    input logic              read,        // head of read_chan, may be the pop itself
    input logic [CHAN_W-1:0] read_chan,
    input logic [ WIDTH-1:0] read_data,
    input logic              track_pick,  // free input, follow this push

    output logic [ NUM_CH-1:0][COUNT_W-1:0] ref_count,
    output logic                            tracking,
    output logic [ CHAN_W-1:0]              tracked_chan,
    output logic [  WIDTH-1:0]              tracked_data,
    output logic [COUNT_W-1:0]              ahead
);

  // REFERENCE COUNTS
  for (genvar c = 0; c < NUM_CH; c++) begin : g_count
    logic push_here;
    logic pop_here;

    assign push_here = push && push_chan == CHAN_W'(c);
    assign pop_here  = pop && pop_chan == CHAN_W'(c);

    always_ff @(posedge clk) begin
      if (!rst_n) ref_count[c] <= '0;
      else ref_count[c] <= ref_count[c] + COUNT_W'(push_here) - COUNT_W'(pop_here);
    end
  end

  // TRACKED ITEM
  // The items ahead of the tracked one are counted down by the pops of its channel, so it must be
  // the head of that channel when none is left ahead. Only the first picked push after a reset is
  // followed.
  logic               tracked_out;
  logic               tracked_pop;
  logic [COUNT_W-1:0] ahead_at_push;

  assign tracked_pop = tracking && pop && pop_chan == tracked_chan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking    <= 1'b0;
      tracked_out <= 1'b0;
    end else begin
      if (tracked_pop) begin
        if (ahead == '0) begin
          tracking    <= 1'b0;
          tracked_out <= 1'b1;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
      if (!tracking && !tracked_out && push && track_pick) begin
        tracking      <= 1'b1;
        tracked_chan  <= push_chan;
        tracked_data  <= push_data;
        ahead         <= ref_count[push_chan] - COUNT_W'(pop && pop_chan == push_chan);
        ahead_at_push <= ref_count[push_chan] - COUNT_W'(pop && pop_chan == push_chan);
      end
    end
  end

  // HEAD READ
  // A read with a latency returns the word that was at the head when it was asked for, so the
  // check is taken from the cycle of the request.
  logic head_read;
  logic head_read_q;
  logic read_checked;

  assign head_read = tracking && read && read_chan == tracked_chan && ahead == '0;

  always_ff @(posedge clk) head_read_q <= rst_n && head_read;

  assign read_checked = (READ_LATENCY == 0) ? head_read : head_read_q;

  // EXACTLY ONCE, IN ORDER
  a_tracked_chan_in_range :
  assert property (@(posedge clk) !rst_n || !tracking || 32'(tracked_chan) < NUM_CH);

  a_tracked_held :
  assert property (@(posedge clk) !rst_n || !tracking || ahead < ref_count[tracked_chan]);

  a_tracked_read_in_order :
  assert property (@(posedge clk) !rst_n || !read_checked || read_data == tracked_data);

  // REACHABILITY
  c_tracked_through_full :
  cover property (@(posedge clk) rst_n && read_checked && ahead_at_push == COUNT_W'(DEPTH - 1));

endmodule
