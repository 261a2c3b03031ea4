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
    input logic              read_req,
    input logic [CHAN_W-1:0] read_chan,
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
      .read_req  (read_req),
      .read_chan (read_chan),
      .read_entry(read_entry),
      .pop_valid (pop_valid),
      .pop_chan  (pop_chan),
      .count     (count)
  );

  // REFERENCE COUNTS
  // A pop of an empty queue is ignored.
  logic [NUM_CH-1:0][QCNT_W-1:0] ref_count;
  logic [NUM_CH-1:0]             push_here;
  logic [NUM_CH-1:0]             pop_here;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ref
    assign push_here[c] = push_valid && push_chan == CHAN_W'(c);
    assign pop_here[c]  = pop_valid && pop_chan == CHAN_W'(c) && ref_count[c] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) ref_count[c] <= '0;
      else ref_count[c] <= ref_count[c] + QCNT_W'(push_here[c]) - QCNT_W'(pop_here[c]);
    end

    a_count :
    assert property (@(posedge clk) !rst_n || count[c] == ref_count[c]);

    a_count_range :
    assert property (@(posedge clk) !rst_n || count[c] <= QCNT_W'(QUEUE_DEPTH));

    // induction helper
    a_pointers :
    assert property (@(posedge clk)
        !rst_n || u_cmdq.write_ptr[c] == u_cmdq.read_ptr[c] + QPTR_W'(ref_count[c]));
  end

  // ENVIRONMENT
  // The register block refuses a CMD write to a full queue, and channel numbers stay in range.
  always_comb begin
    if (rst_n) begin
      assume (32'(push_chan) < NUM_CH);
      assume (32'(read_chan) < NUM_CH);
      assume (32'(pop_chan) < NUM_CH);
      assume (!push_valid || ref_count[push_chan] < QCNT_W'(QUEUE_DEPTH));
    end
  end

  // TRACKED ENTRY
  // One push, picked freely, is followed until it is popped. Pops of its channel count down the
  // entries ahead of it, so a head read of that channel must return it when none is left ahead.
  logic              tracking;
  logic              tracked_out;
  logic [CHAN_W-1:0] tracked_chan;
  cmd_t              tracked_entry;
  logic [QCNT_W-1:0] ahead;
  logic [QCNT_W-1:0] ahead_at_push;
  logic              tracked_pop;

  assign tracked_pop = tracking && pop_here[tracked_chan];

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
      if (!tracking && !tracked_out && push_valid && track_pick) begin
        tracking      <= 1'b1;
        tracked_chan  <= push_chan;
        tracked_entry <= push_entry;
        ahead         <= ref_count[push_chan] - QCNT_W'(pop_here[push_chan]);
        ahead_at_push <= ref_count[push_chan] - QCNT_W'(pop_here[push_chan]);
      end
    end
  end

  logic head_read_q;  // last cycle read the tracked entry at its queue head

  always_ff @(posedge clk) begin
    head_read_q <= rst_n && tracking && read_req && read_chan == tracked_chan && ahead == '0;
  end

  a_tracked_held :
  assert property (@(posedge clk) !rst_n || !tracking || ahead < ref_count[tracked_chan]);

  a_tracked_head :
  assert property (@(posedge clk) !rst_n || !head_read_q || read_entry == tracked_entry);

  // REACHABILITY
  c_head_after_full :
  cover property (@(posedge clk) rst_n && head_read_q && ahead_at_push == QCNT_W'(QUEUE_DEPTH - 1));

  c_push_pop_beside_full :
  cover property (@(posedge clk)
      rst_n && (push_here & pop_here) != '0 && ref_count[push_chan] == 3'd3 &&
      ref_count[0] == 3'd4);

  // INDUCTION HELPERS
  logic [ADDR_W-1:0] tracked_addr;

  assign tracked_addr = ADDR_W'(tracked_chan * QUEUE_DEPTH +
                                QPTR_W'(u_cmdq.read_ptr[tracked_chan] + QPTR_W'(ahead)));

  a_tracked_chan :
  assert property (@(posedge clk) !rst_n || !tracking || 32'(tracked_chan) < NUM_CH);

  a_tracked_stored :
  assert property (@(posedge clk) !rst_n || !tracking || u_cmdq.u_ram.u_peek.word == tracked_entry);

endmodule

bind lao_ram_1r1w lao_fv_peek #(
    .WIDTH(WIDTH)
) u_peek (.word(g_array.mem[lao_ctl_cmdq_fv.tracked_addr]));
