// Assertions on the slot sequence, request answers and the NCO phase invariants.
module lao_nco_chk
  import lao_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 8
) (
    input logic                       clk,
    input logic                       rst_n_port,
    input logic                       rst_n_unit,
    input logic                       take,
    input logic                       ready,
    input logic                       seq_valid,
    input logic      [    SLOT_W-1:0] seq_slot,
    input logic      [    SLOT_W-1:0] req_slot,
    input logic      [    SLOT_W-1:0] upd_slot,
    input logic      [    SLOT_W-1:0] meas_slot,
    input slot_t                      slot,
    input tick_t    [NUM_ENGINES-1:0] tick,
    input rep_cfg_t [NUM_ENGINES-1:0] cfg,
    input logic                       req_valid,
    input logic                       req_ready,
    input logic                       req_accept,
    input logic                       rsp_valid
);

  localparam int unsigned NUM_CHANNELS = SLOTS * NUM_ENGINES;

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
  localparam int unsigned TAKE_TO_SLOT = 5;

  // CHANNEL HISTORY FROM THE TICKS
  logic  [     RATIO_W-1:0]               ratio_q    [NUM_CHANNELS];
  logic  [       LEN_W-1:0]               len_q      [NUM_CHANNELS];
  logic  [   NUM_CODES-1:0][SECLEN_W-1:0] sec_len_q  [NUM_CHANNELS];
  tick_t                                  prev_q     [NUM_CHANNELS];
  logic  [NUM_CHANNELS-1:0]               prev_run_q;

  logic  [ NUM_ENGINES-1:0]               scp_ok;
  logic  [ NUM_ENGINES-1:0]               chip_ok;
  logic  [ NUM_ENGINES-1:0]               sec_ok;
  logic  [ NUM_ENGINES-1:0]               advance_ok;
  logic  [ NUM_ENGINES-1:0]               dump_ok;

  always_comb begin
    scp_ok     = '1;
    chip_ok    = '1;
    sec_ok     = '1;
    advance_ok = '1;
    dump_ok    = '1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      int unsigned                               ch;
      logic        [  RATIO_W-1:0]               ratio;
      logic        [    LEN_W-1:0]               len;
      logic        [NUM_CODES-1:0][SECLEN_W-1:0] sec_len;
      logic        [         45:0]               product;
      tick_t                                     prev;
      int                                        pos;
      int                                        wraps;
      longint                                    moved;
      int                                        expected;

      moved     = 0;
      expected  = 0;
      ch        = SLOTS * e + int'(slot.slot);
      ratio     = tick[e].cfg_load ? cfg[e].ratio : ratio_q[ch];
      len       = tick[e].cfg_load && !tick[e].dump ? cfg[e].code_len : len_q[ch];
      sec_len   = tick[e].cfg_load && !tick[e].dump ? cfg[e].sec_len : sec_len_q[ch];
      prev      = prev_q[ch];

      // subcarrier phase is the code phase times the ratio
      product   = {2'b00, tick[e].chip, tick[e].frac[FRAC_W-1-:16]} * 46'(ratio);
      scp_ok[e] = !(slot.valid && tick[e].run) || (tick[e].scp == product[SCP_W-1:0]);

      // chip moves and wraps against the previous sample of the channel
      pos       = int'(prev.chip) + int'(tick[e].chip_step);
      wraps     = 0;
      if (pos < 0) wraps = -1;
      else if (pos >= 2 * int'(len)) wraps = 2;
      else if (pos >= int'(len)) wraps = 1;
      // a start reloads the phase, which shows as a cfg_load away from a boundary
      if (slot.valid && tick[e].run && prev_run_q[ch] && !(tick[e].cfg_load && !tick[e].dump) &&
          len != '0) begin
        chip_ok[e] = (pos - wraps * int'(len)) == int'(tick[e].chip);
        // a sync boundary moves the indices by its own adjustment
        if (!(tick[e].dump && tick[e].sec_wipe && !prev.sec_wipe)) begin
          for (int k = 0; k < NUM_CODES; k++) begin
            expected = int'(prev.sec_idx[k]) + wraps;
            if (expected < 0) expected += int'(sec_len[k]);
            for (int turn = 0; turn < 3; turn++) begin
              if (expected >= int'(sec_len[k]) && sec_len[k] != '0) expected -= int'(sec_len[k]);
            end
            if (expected != int'(tick[e].sec_idx[k])) sec_ok[e] = 1'b0;
          end
        end
        moved = (longint'(tick[e].chip_step) <<< 32) + longint'(tick[e].frac) -
                longint'(prev.frac) - longint'(prev.code_rate);
        // an epoch flag needs a net forward wrap, so a backward slew across the wrap shows none
        if (tick[e].dump) begin
          advance_ok[e] = (moved >= -(64'sd1 <<< 32)) && (moved <= (64'sd1 <<< 32)) &&
                          (!tick[e].epoch || wraps >= 1);
        end else begin
          // no slew away from a boundary, so the epoch flag is exactly the forward wrap
          advance_ok[e] = (moved == 0) && (tick[e].epoch == (wraps == 1));
        end
      end

      dump_ok[e] = !tick[e].dump || tick[e].istart;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_run_q <= '0;
    end else if (slot.valid) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        int unsigned ch;
        ch = SLOTS * e + int'(slot.slot);
        prev_run_q[ch] <= tick[e].run;
        prev_q[ch]     <= tick[e];
        if (tick[e].cfg_load) begin
          ratio_q[ch] <= cfg[e].ratio;
          if (!tick[e].dump) begin
            len_q[ch]     <= cfg[e].code_len;
            sec_len_q[ch] <= cfg[e].sec_len;
          end
        end
      end
    end
  end

  // The single-expression properties are also written as one clocked expression with the reset
  // folded in, the only form the proof flow reads.
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    a_scp_is_code_times_ratio :
    assert property (@(posedge clk) !rst_n || scp_ok[e]);
    a_chip_step_matches_phase :
    assert property (@(posedge clk) !rst_n || chip_ok[e]);
    a_sec_index_follows_wraps :
    assert property (@(posedge clk) !rst_n || sec_ok[e]);
    a_phase_advances_by_rate :
    assert property (@(posedge clk) !rst_n || advance_ok[e]);
    a_dump_starts_integration :
    assert property (@(posedge clk) !rst_n || dump_ok[e]);
    a_dump_starts_integration_sequence :
    assert property (@(posedge clk) disable iff (!rst_n) tick[e].dump |-> tick[e].istart);
    a_idle_slot_quiet :
    assert property (@(posedge clk)
      !rst_n || slot.valid || !(tick[e].run || tick[e].prefill || tick[e].cfg_load));
  end

  // SLOT SEQUENCE
  logic                   last_valid_q;
  logic [     SLOT_W-1:0] last_slot_q;
  logic [     TIME_W-1:0] last_time_q;
  smp_t                   last_smp_q;
  logic [TAKE_TO_SLOT-1:0] take_hist_q;
  logic                   follows;
  logic                   order_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      take_hist_q   <= '0;
    end else begin
      last_valid_q <= slot.valid;
      take_hist_q   <= {take_hist_q[TAKE_TO_SLOT-2:0], take};
    end
    last_slot_q <= slot.slot;
    last_time_q <= slot.time_at;
    last_smp_q  <= slot.smp;
  end

  // slots 1 and 2 follow in the next cycles with the same sample, and slot 0 follows only a slot 2
  assign follows = slot.valid && slot.slot == last_slot_q + 2'd1 && slot.time_at == last_time_q &&
                   slot.smp == last_smp_q;
  always_comb begin
    order_ok = 1'b1;
    if (last_valid_q && last_slot_q != 2'd2) order_ok = follows;
    if (slot.valid && slot.slot != 2'd0 && !(last_valid_q && follows)) order_ok = 1'b0;
    if (slot.valid && slot.slot == 2'd3) order_ok = 1'b0;
  end

  a_slot_order :
  assert property (@(posedge clk) !rst_n || order_ok);
  a_slot_order_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot.valid && slot.slot == 2'd0 |=> slot.valid && slot.slot == 2'd1 ##1
                                        slot.valid && slot.slot == 2'd2);
  a_take_to_slot :
  assert property (@(posedge clk) !rst_n || !take_hist_q[TAKE_TO_SLOT-1] ||
                                   (slot.valid && slot.slot == 2'd0));
  a_take_to_slot_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> ##TAKE_TO_SLOT slot.valid && slot.slot == 2'd0);
  a_slot_from_take :
  assert property (@(posedge clk) !rst_n ||
                                     !(slot.valid && slot.slot == 2'd0 && !take_hist_q[TAKE_TO_SLOT-1]));

  // SLOT INDICES
  // Every slot number that selects one of a lane's three channel entries stays below SLOTS.
  a_seq_slot_range :
  assert property (@(posedge clk) !rst_n || 32'(seq_slot) < SLOTS);
  a_req_slot_range :
  assert property (@(posedge clk) !rst_n || 32'(req_slot) < SLOTS);
  a_upd_slot_range :
  assert property (@(posedge clk) !rst_n || 32'(upd_slot) < SLOTS);
  a_meas_slot_range :
  assert property (@(posedge clk) !rst_n || 32'(meas_slot) < SLOTS);
  a_bus_slot_range :
  assert property (@(posedge clk) !rst_n || !slot.valid || 32'(slot.slot) < SLOTS);

  // SLOT SERVICE
  // The same properties as the slot sequence proof: served holds the slots of the current sample
  // seen so far, so every slot follows exactly the slots below it.
  logic             took_q;
  logic [SLOTS-1:0] served_q;
  logic [SLOTS-1:0] slot_bit;

  assign slot_bit = seq_valid ? SLOTS'(1) << seq_slot : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      took_q   <= 1'b0;
      served_q <= '0;
    end else begin
      took_q   <= take;
      served_q <= (seq_valid && seq_slot == SLOT_W'(SLOTS - 1)) ? '0 : served_q | slot_bit;
    end
  end

  a_slot_in_turn :
  assert property (@(posedge clk)
    !rst_n || !seq_valid || served_q == SLOTS'((1 << seq_slot) - 1));
  a_no_gap :
  assert property (@(posedge clk) !rst_n || served_q == '0 || seq_valid);
  a_take_starts :
  assert property (@(posedge clk) !rst_n || !took_q || (seq_valid && seq_slot == '0));
  a_start_taken :
  assert property (@(posedge clk) !rst_n || !(seq_valid && seq_slot == '0) || took_q);
  a_each_slot_once_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |=> seq_valid && seq_slot == 2'd0 ##1 seq_valid && seq_slot == 2'd1
             ##1 seq_valid && seq_slot == 2'd2);

  // SAMPLE HANDSHAKE
  // The sequencer takes one sample every three cycles at most, and is ready whenever idle.
  a_take_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take ##1 !take);
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !seq_valid |=> ready || seq_valid);
  a_req_ready_in_reset :
  assert property (@(posedge clk) !rst_n_unit |-> !req_ready);

  // REQUESTS
  // Answers come in request order, so the arrival times of the open requests form a queue.
  localparam int unsigned OPEN_MAX = 16;

  logic [                 7:0] now_q;
  logic [                 7:0] arrival_q  [OPEN_MAX];
  logic [$clog2(OPEN_MAX)-1:0] head_q;
  logic [$clog2(OPEN_MAX)-1:0] tail_q;
  logic [  $clog2(OPEN_MAX):0] open_q;
  logic [                 7:0] oldest_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q  <= '0;
      head_q <= '0;
      tail_q <= '0;
      open_q <= '0;
    end else begin
      now_q <= now_q + 8'd1;
      if (req_accept) begin
        arrival_q[tail_q] <= now_q;
        tail_q            <= tail_q + 1'b1;
      end
      if (rsp_valid && open_q != '0) head_q <= head_q + 1'b1;
      open_q <= open_q + ($clog2(
          OPEN_MAX
      ) + 1)'(req_accept) - ($clog2(
          OPEN_MAX
      ) + 1)'(rsp_valid && open_q != '0);
    end
  end

  assign oldest_age = now_q - arrival_q[head_q];

  a_accept_ready :
  assert property (@(posedge clk) !rst_n || !(req_accept && !(req_valid && req_ready)));
  a_accept_all :
  assert property (@(posedge clk) !rst_n || !(req_valid && req_ready && !req_accept));
  a_rsp_requested :
  assert property (@(posedge clk) !rst_n || !(rsp_valid && open_q == '0));
  a_rsp_bound_age :
  assert property (@(posedge clk) !rst_n || open_q == '0 || oldest_age <= 8'(NCO_RSP_BOUND));
  a_rsp_bound_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_ready |-> ##[1:NCO_RSP_BOUND] rsp_valid);

endmodule
