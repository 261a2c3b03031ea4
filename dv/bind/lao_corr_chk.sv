// Assertions on the correlator, its dump buffers and its dump stream.
module lao_corr_chk
  import lao_pkg::*;
#(
  parameter int unsigned NUM_ENGINES = 8
) (
  input logic                                      clk,
  input logic                                      rst_n_unit,
  input slot_t                                     slot,
  input tick_t [NUM_ENGINES-1:0]                   tick,
  input logic                                      dump_valid,
  input logic                                      dump_ready,
  input dump_t                                     dump,
  input logic  [SLOTS*NUM_ENGINES-1:0]             buf_full,
  input logic  [SLOTS*NUM_ENGINES-1:0]             buf_write,
  input logic  [SLOTS*NUM_ENGINES-1:0]             buf_take
);

  localparam int unsigned NUM_CHANNELS = SLOTS * NUM_ENGINES;
  localparam int unsigned DEPTH = 4;  // pipeline, buffer and output register
  localparam int unsigned PTR_W = $clog2(DEPTH);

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

  // SAMPLE COUNT MODEL
  // Acc ticks are counted at the slot bus, ahead of the replica delay, and each dump tick queues
  // the count it must carry.
  logic [CNT_W-1:0] acc_count[NUM_CHANNELS];
  logic [CNT_W-1:0] expected [NUM_CHANNELS][DEPTH];
  logic [PTR_W-1:0] wr_ptr   [NUM_CHANNELS];
  logic [PTR_W-1:0] rd_ptr   [NUM_CHANNELS];
  logic [PTR_W:0]   pending  [NUM_CHANNELS];
  logic             fire;
  logic [CNT_W-1:0] head_count;
  logic [PTR_W:0]   head_pending;
  logic             queue_overflow;

  assign fire = dump_valid && dump_ready;

  always_comb begin
    head_count   = '0;
    head_pending = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (dump.chan == CHAN_W'(c)) begin
        head_count   = expected[c][rd_ptr[c]];
        head_pending = pending[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_overflow <= 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        acc_count[c] <= '0;
        wr_ptr[c]    <= '0;
        rd_ptr[c]    <= '0;
        pending[c]   <= '0;
      end
    end else begin
      queue_overflow <= 1'b0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        for (int s = 0; s < SLOTS; s++) begin
          automatic int c = SLOTS * e + s;
          automatic logic push = slot.valid && slot.slot == SLOT_W'(s) && tick[e].dump;
          automatic logic pop = fire && dump.chan == CHAN_W'(c) && pending[c] != 0;
          if (slot.valid && slot.slot == SLOT_W'(s)) begin
            acc_count[c] <= (tick[e].istart ? '0 : acc_count[c]) + CNT_W'(tick[e].acc);
          end
          if (push) begin
            expected[c][wr_ptr[c]] <= acc_count[c];
            wr_ptr[c] <= wr_ptr[c] + 1'b1;
            if (pending[c] == (PTR_W + 1)'(DEPTH) && !pop) begin
              queue_overflow <= 1'b1;
            end
          end
          if (pop) begin
            rd_ptr[c] <= rd_ptr[c] + 1'b1;
          end
          pending[c] <= pending[c] + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
        end
      end
    end
  end

  // HANDSHAKE HISTORY
  logic  stalled;  // valid without ready in the previous cycle
  dump_t stalled_dump;
  logic  prev_valid;
  logic [SLOT_W-1:0] prev_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled    <= 1'b0;
      prev_valid <= 1'b0;
    end else begin
      stalled    <= dump_valid && !dump_ready;
      prev_valid <= slot.valid;
    end
    stalled_dump <= dump;
    prev_slot    <= slot.slot;
  end

  // SAMPLES AND DUMP COUNTS
  // SLOT INDEX
  a_slot_range :
  assert property (@(posedge clk) !rst_n || !slot.valid || 32'(slot.slot) < SLOTS);

`ifndef FORMAL
  a_dump_count_matches_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> head_pending != 0 && dump.count == head_count)
  else $error("dump of channel %0d carries %0d samples, %0d were accumulated",
              dump.chan, dump.count, head_count);

  a_count_queue_no_overflow_sva :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow);
`endif

  a_dump_count_matches :
  assert property (@(posedge clk)
      !rst_n || !fire || (head_pending != 0 && dump.count == head_count));

  a_count_queue_no_overflow :
  assert property (@(posedge clk) !rst_n || !queue_overflow);

  // A channel is read one cycle ahead of its write-back, so it must not come round in two
  // consecutive cycles.
`ifndef FORMAL
  a_slot_revisit_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot.valid && $past(slot.valid) |-> slot.slot != $past(slot.slot));
`endif

  a_slot_revisit :
  assert property (@(posedge clk)
      !rst_n || !slot.valid || !prev_valid || slot.slot != prev_slot);

  // DUMP STREAM
`ifndef FORMAL
  a_dump_held_while_stalled_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid && !dump_ready |=> dump_valid && $stable(dump));

  a_dump_chan_in_build_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid |-> dump.chan < CHAN_W'(NUM_CHANNELS));
`endif

  a_dump_held_while_stalled :
  assert property (@(posedge clk)
      !rst_n || !stalled || (dump_valid && dump == stalled_dump));

  a_dump_chan_in_build :
  assert property (@(posedge clk)
      !rst_n || !dump_valid || dump.chan < CHAN_W'(NUM_CHANNELS));

  // DUMP BUFFERS
`ifndef FORMAL
  a_no_overwrite_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      |buf_write |-> (buf_write & buf_full & ~buf_take) == '0)
  else $error("dump buffer overwritten while full: %b",
              $sampled(buf_write & buf_full & ~buf_take));

  a_take_full_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      |buf_take |-> (buf_take & ~buf_full) == '0 && $onehot(buf_take));
`endif

  a_no_overwrite :
  assert property (@(posedge clk) !rst_n || (buf_write & buf_full & ~buf_take) == '0);

  a_take_full :
  assert property (@(posedge clk)
      !rst_n || buf_take == '0 ||
      ((buf_take & ~buf_full) == '0 && (buf_take & (buf_take - 1'b1)) == '0));

  // SATURATION
`ifndef FORMAL
  a_no_sat_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_valid && dump.count <= CNT_W'(DUMP_MAX_SAMPLES) |-> !dump.sat);
`endif

  a_no_sat :
  assert property (@(posedge clk)
      !rst_n || !dump_valid || dump.count > CNT_W'(DUMP_MAX_SAMPLES) || !dump.sat);

endmodule
