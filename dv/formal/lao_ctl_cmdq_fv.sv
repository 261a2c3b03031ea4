// Formal harness of the command queues with reference counts and one tracked entry.
module lao_ctl_cmdq_fv
  import lao_pkg::*;
  import lao_ctl_pkg::*;
#(
    parameter int unsigned NUM_CH = 3
) (
    input logic clk,

    // free inputs, chosen by the solver in every cycle
    input logic              reset_pick,
    input logic              push_valid,
    input logic [CHAN_W-1:0] push_chan,
    input cmd_t              push_entry,
    input logic              head_req,
    input logic [CHAN_W-1:0] head_chan,
    input logic              pop_valid,
    input logic [CHAN_W-1:0] pop_chan,
    input logic              track_pick
);

  localparam int unsigned ADDR_W = $clog2(NUM_CH * QUEUE_DEPTH);

  // RESET
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first && !reset_pick;

  // DUT
  logic                          read_valid;
  logic [CHAN_W-1:0]             read_chan;
  cmd_t                          read_entry;
  logic [NUM_CH-1:0][QCNT_W-1:0] count;

  lao_ctl_cmdq #(
      .NUM_CH(NUM_CH)
  ) u_cmdq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_chan (push_chan),
      .push_entry(push_entry),
      .head_req  (head_req),
      .head_chan (head_chan),
      .read_valid(read_valid),
      .read_chan (read_chan),
      .read_entry(read_entry),
      .pop_valid (pop_valid),
      .pop_chan  (pop_chan),
      .count     (count)
  );

  // REFERENCE COUNTS AND TRACKED ENTRY
  // A pop of an empty queue is ignored. One push, picked freely, is followed until it is popped,
  // and every head read the queue issues for its channel must return it once no entry is left
  // ahead of it.
  logic [NUM_CH-1:0][QCNT_W-1:0] ref_count;
  logic                          pop_taken;
  logic                          tracking;
  logic [CHAN_W-1:0]             tracked_chan;
  cmd_t                          tracked_entry;
  logic [QCNT_W-1:0]             ahead;

  assign pop_taken = pop_valid && ref_count[pop_chan] != '0;

  lao_fv_tracker #(
      .WIDTH       ($bits(cmd_t)),
      .DEPTH       (QUEUE_DEPTH),
      .COUNT_W     (QCNT_W),
      .NUM_CH      (NUM_CH),
      .CHAN_W      (CHAN_W),
      .READ_LATENCY(1)
  ) u_tracker (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push_valid),
      .push_chan   (push_chan),
      .push_data   (push_entry),
      .pop         (pop_taken),
      .pop_chan    (pop_chan),
      .read        (read_valid),
      .read_chan   (read_chan),
      .read_data   (read_entry),
      .track_pick  (track_pick),
      .ref_count   (ref_count),
      .tracking    (tracking),
      .tracked_chan(tracked_chan),
      .tracked_data(tracked_entry),
      .ahead       (ahead)
  );

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ref
    a_count :
    assert property (@(posedge clk) !rst_n || count[c] == ref_count[c]);

    a_count_range :
    assert property (@(posedge clk) !rst_n || count[c] <= QCNT_W'(QUEUE_DEPTH));

    // induction helper
    a_pointers :
    assert property (@(posedge clk)
        !rst_n || u_cmdq.write_ptr[c] == u_cmdq.read_ptr[c] + QPTR_W'(ref_count[c]));
  end

  // HEAD READS
  // A head asked for together with a pop of its channel is dropped, whether or not the pop is
  // taken, because the head moves in that cycle.
  logic              head_req_q;
  logic [CHAN_W-1:0] head_chan_q;
  logic              head_popped_q;

  always_ff @(posedge clk) begin
    head_req_q    <= rst_n && head_req;
    head_chan_q   <= head_chan;
    head_popped_q <= rst_n && head_req && pop_valid && pop_chan == head_chan;
  end

  a_read_from_filled_queue :
  assert property (@(posedge clk) !rst_n || !read_valid || count[read_chan] != '0);

  a_read_requested :
  assert property (@(posedge clk) !rst_n || !read_valid || (head_req_q && read_chan == head_chan_q));

  a_no_read_after_pop :
  assert property (@(posedge clk) !rst_n || !head_popped_q || !read_valid);

  // ENVIRONMENT
  // The register block refuses a CMD write to a full queue, and channel numbers stay in range.
  // The evaluator asks only for the head of a queue that holds a command, because its pick needs
  // one; its checker asserts that. The head of an empty queue is the word of the next push.
  always_comb begin
    if (rst_n) begin
      assume (32'(push_chan) < NUM_CH);
      assume (32'(head_chan) < NUM_CH);
      assume (32'(pop_chan) < NUM_CH);
      assume (!push_valid || ref_count[push_chan] < QCNT_W'(QUEUE_DEPTH));
      assume (!head_req || ref_count[head_chan] != '0);
    end
  end

  // REACHABILITY
  c_push_pop_beside_full :
  cover property (@(posedge clk)
      rst_n && push_valid && pop_taken && push_chan == pop_chan && ref_count[push_chan] == 3'd3 &&
      ref_count[0] == 3'd4);

  c_read_of_full_queue :
  cover property (@(posedge clk) rst_n && read_valid && count[read_chan] == QCNT_W'(QUEUE_DEPTH));

  // INDUCTION HELPERS
  logic [ADDR_W-1:0] tracked_addr;

  assign tracked_addr = ADDR_W'(tracked_chan * QUEUE_DEPTH +
                                QPTR_W'(u_cmdq.read_ptr[tracked_chan] + QPTR_W'(ahead)));

  a_tracked_stored :
  assert property (@(posedge clk) !rst_n || !tracking || u_cmdq.u_ram.u_peek.word == tracked_entry);

endmodule

bind lao_ram_1r1w lao_fv_peek #(
    .WIDTH(WIDTH)
) u_peek (.word(g_array.mem[lao_ctl_cmdq_fv.tracked_addr]));
