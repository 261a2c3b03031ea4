// Formal harness of the loop queue with one tracked dump.
module lao_trk_queue_fv
  import lao_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic  reset_pick,
    input logic  push,
    input dump_t push_dump,
    input logic  pop,
    input logic  track_pick
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned MAX_WAIT = 2;  // cycles from a stored dump to a valid head

  // RESET
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first && !reset_pick;

  // DUT
  logic           head_valid;
  dump_t          head;
  logic [PTR_W:0] occupancy;
  logic           overflow;

  lao_trk_queue #(
      .DEPTH(DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_dump (push_dump),
      .head_valid(head_valid),
      .head      (head),
      .pop       (pop),
      .occupancy (occupancy),
      .overflow  (overflow)
  );

  // NEIGHBOUR RULES
  // The datapath pops only a valid head, and the queue is deeper than the dumps that can be in
  // flight, so no dump arrives while it is full.
  always_comb begin
    assume (!pop || head_valid);
    assume (!push || occupancy < (PTR_W + 1)'(DEPTH));
  end

  // TRACKED DUMP
  logic [PTR_W:0] ref_count;
  logic           tracking;
  dump_t          tracked_dump;
  logic [PTR_W:0] ahead;

  lao_fv_tracker #(
      .WIDTH  ($bits(dump_t)),
      .DEPTH  (DEPTH),
      .COUNT_W(PTR_W + 1)
  ) u_tracker (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .push_chan   (1'b0),
      .push_data   (push_dump),
      .pop         (pop),
      .pop_chan    (1'b0),
      .read        (pop),
      .read_chan   (1'b0),
      .read_data   (head),
      .track_pick  (track_pick),
      .ref_count   (ref_count),
      .tracking    (tracking),
      .tracked_chan(),
      .tracked_data(tracked_dump),
      .ahead       (ahead)
  );

  // HEAD WAIT
  logic [1:0] wait_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || head_valid || ref_count == '0) wait_cycles <= '0;
    else wait_cycles <= wait_cycles + 1'b1;
  end

  // OCCUPANCY
  a_occupancy_counts_dumps :
  assert property (@(posedge clk) !rst_n || occupancy == ref_count);

  a_no_overflow :
  assert property (@(posedge clk) !rst_n || !overflow);

  // PROGRESS
  a_head_within_wait :
  assert property (@(posedge clk) !rst_n || wait_cycles <= 2'(MAX_WAIT));

  // REACHABILITY
  c_full_head_waits :
  cover property (@(posedge clk) rst_n && head_valid && !pop && occupancy == (PTR_W + 1)'(DEPTH));

  // INDUCTION HELPERS
  // Internal relations that hold in every reachable state, so that k-induction closes. The tracked
  // dump is at the head, in the RAM read register, or still in the RAM.
  logic [PTR_W:0] in_flight;
  logic [PTR_W:0] ram_ahead;
  logic [PTR_W-1:0] tracked_addr;

  assign in_flight    = (PTR_W + 1)'(head_valid) + (PTR_W + 1)'(u_queue.read_busy);
  assign ram_ahead    = ahead - in_flight;
  assign tracked_addr = u_queue.rd_ptr + PTR_W'(ram_ahead);

  a_stored :
  assert property (@(posedge clk)
      !rst_n || 32'(ref_count) == 32'(u_queue.stored) + 32'(in_flight));

  a_pointers :
  assert property (@(posedge clk) !rst_n || u_queue.wr_ptr == u_queue.rd_ptr + PTR_W'(u_queue.stored));

  a_tracked_at_head :
  assert property (@(posedge clk)
      !rst_n || !tracking || !head_valid || ahead != '0 || head == tracked_dump);

  a_tracked_in_read :
  assert property (@(posedge clk)
      !rst_n || !tracking || !u_queue.read_busy || ahead != (PTR_W + 1)'(head_valid) ||
      u_queue.read_data == tracked_dump);

  a_tracked_in_ram :
  assert property (@(posedge clk)
      !rst_n || !tracking || ahead < in_flight || u_queue.u_ram.u_peek.word == tracked_dump);

endmodule

bind lao_ram_1r1w lao_fv_peek #(
    .WIDTH(WIDTH)
) u_peek (.word(g_array.mem[lao_trk_queue_fv.tracked_addr]));
