// One NCO lane: the three channels of an engine, their commits, updates and ticks.
module lao_nco_lane
  import lao_pkg::*;
  import lao_nco_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SLOT CYCLE
    input logic              seq_valid,
    input logic [SLOT_W-1:0] seq_slot,
    input logic [TIME_W-1:0] seq_time,
    input logic              seq_meas,
    input logic              seq_tload,

    // REQUESTS
    input  logic                   req_hit,
    input  logic      [SLOT_W-1:0] req_slot,
    input  logic      [       2:0] req_kind,
    input  chan_cfg_t              req_cfg,
    output logic      [       1:0] rsp_result_q,
    output logic      [ GEN_W-1:0] rsp_gen_q,
    output logic      [TIME_W-1:0] rsp_time_q,

    // LOOP UPDATES
    input logic              upd_hit,
    input logic [SLOT_W-1:0] upd_slot,
    input upd_t              upd_in,

    // COMMIT NOTICES
    output logic [SLOTS-1:0]             notice_pend,
    output logic [SLOTS-1:0]             notice_failed,
    output logic [SLOTS-1:0][ GEN_W-1:0] notice_gen,
    output logic [SLOTS-1:0][TIME_W-1:0] notice_time,
    input  logic [SLOTS-1:0]             notice_clear,

    // STATUS
    output logic [SLOTS-1:0] running,
    output logic [SLOTS-1:0] late_pulse,

    // MEASUREMENT LATCH
    input  logic  [SLOT_W-1:0] meas_rd_slot,
    output meas_t              meas_rd_data,

    // TICK
    output tick_t    tick,
    output rep_cfg_t tick_cfg
);

  // CHANNEL REGISTERS
  state_t state_q[SLOTS];
  logic [SLOTS-1:0] run_q;
  logic [GEN_W-1:0] gen_q[SLOTS];
  logic [SLOTS-1:0] armed_q;
  logic [2:0] arm_kind_q[SLOTS];
  chan_cfg_t arm_cfg_q[SLOTS];
  logic [SLOTS-1:0] cfg_sent_q;
  logic [SLOTS-1:0] done_q;  // last armed item took effect
  logic [TIME_W-1:0] done_time_q[SLOTS];
  logic [SLOTS-1:0] notice_q;
  logic [SLOTS-1:0] notice_failed_q;
  logic [GEN_W-1:0] notice_gen_q[SLOTS];
  logic [SLOTS-1:0] upd_pend_q;
  upd_t upd_q[SLOTS];
  logic [1:0] upd_owed_q[SLOTS];  // dumps whose update has not arrived
  logic [SLOTS-1:0] late_q;
  meas_t meas_q[SLOTS];

  stage2_t s2_q;
  stage3_t s3_q;
  stage3_t s3_d;

  // SLOT READ AND EVENTS
  // Slot numbers are compared with each of the three entries rather than used as an index, so
  // the unused code 3 selects no entry. The start time and integration end are compared on every
  // entry before the select, to keep the wide compares off the slot decode.
  state_t cur;
  chan_cfg_t cur_cfg;
  logic cur_run;
  logic cur_armed;
  logic [2:0] cur_kind;
  logic cur_cfg_sent;
  logic cur_upd_pend;
  upd_t cur_upd;
  logic [GEN_W-1:0] cur_gen;
  logic [1:0] cur_owed;
  logic cur_due;  // start time reached
  logic cur_ended;  // integration end reached
  logic start_wait;
  logic start_now;
  logic start_fail;
  logic [SLOTS-1:0] load_missed_q;  // a start armed in the cycle a loaded sample swept its slot
  logic [SLOTS-1:0] load_missed_d;
  logic cur_load_missed;
  logic prefill;
  logic boundary;
  logic commit_now;
  logic apply_now;
  logic begin_now;
  logic cfg_load;
  logic [GEN_W-1:0] gen_next;

  always_comb begin
    cur          = '0;
    cur_cfg      = '0;
    cur_run      = 1'b0;
    cur_armed    = 1'b0;
    cur_kind     = '0;
    cur_cfg_sent = 1'b0;
    cur_upd_pend = 1'b0;
    cur_upd      = '0;
    cur_gen      = '0;
    cur_owed     = '0;
    cur_due      = 1'b0;
    cur_ended    = 1'b0;
    cur_load_missed = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (seq_slot == SLOT_W'(s)) begin
        cur          = state_q[s];
        cur_cfg      = arm_cfg_q[s];
        cur_run      = run_q[s];
        cur_armed    = armed_q[s];
        cur_kind     = arm_kind_q[s];
        cur_cfg_sent = cfg_sent_q[s];
        cur_upd_pend = upd_pend_q[s];
        cur_upd      = upd_q[s];
        cur_gen      = gen_q[s];
        cur_owed     = upd_owed_q[s];
        cur_due      = time_reached(seq_time, arm_cfg_q[s].start_time);
        cur_ended    = state_q[s].epochs >= state_q[s].e_end;
        cur_load_missed = load_missed_q[s];
      end
    end
  end

  assign start_wait = seq_valid && !cur_run && cur_armed && (cur_kind == NREQ_START);
  assign start_fail = start_wait && (seq_tload || cur_load_missed);
  assign start_now = start_wait && !seq_tload && !cur_load_missed && cur_due;
  assign prefill = start_wait && !seq_tload && !cur_load_missed && !start_now;
  assign boundary = seq_valid && cur_run && cur.integ && cur_ended;
  assign commit_now = boundary && cur_armed && (cur_kind != NREQ_START);
  assign apply_now = boundary && !commit_now && cur_upd_pend && (cur_upd.gen == cur_gen);
  assign begin_now = seq_valid && cur_run && !cur.integ && cur.epoch && aligned(
      cur.n_cur, cur.sec, cur.data_en
  );
  assign cfg_load = ((prefill || start_now) && !cur_cfg_sent) || commit_now;
  assign gen_next = cur_gen + GEN_W'(start_now || commit_now);

  // CHANNEL FLAG UPDATE
  // Slot events are taken first and requests after them, so that a request meets the state the
  // sample of this cycle left behind (a cancel meeting a commit answers committed).
  logic [ SLOTS-1:0] run_d;
  logic [ GEN_W-1:0] gen_d           [SLOTS];
  logic [ SLOTS-1:0] armed_d;
  logic [ SLOTS-1:0] cfg_sent_d;
  logic [ SLOTS-1:0] done_d;
  logic [TIME_W-1:0] done_time_d     [SLOTS];
  logic [ SLOTS-1:0] notice_d;
  logic [ SLOTS-1:0] notice_failed_d;
  logic [ GEN_W-1:0] notice_gen_d    [SLOTS];
  logic [ SLOTS-1:0] upd_pend_d;
  logic [       1:0] upd_owed_d      [SLOTS];
  logic [ SLOTS-1:0] late_d;
  logic [       1:0] rsp_result;
  logic [ GEN_W-1:0] rsp_gen;
  logic [TIME_W-1:0] rsp_time;
  logic [ GEN_W-1:0] req_gen;
  logic              req_armed;
  logic              req_done;
  logic [TIME_W-1:0] req_time;

  always_comb begin
    run_d           = run_q;
    armed_d         = armed_q;
    cfg_sent_d      = cfg_sent_q;
    done_d          = done_q;
    notice_d        = notice_q & ~notice_clear;
    notice_failed_d = notice_failed_q;
    upd_pend_d      = upd_pend_q;
    late_d          = '0;
    load_missed_d   = load_missed_q;
    for (int s = 0; s < SLOTS; s++) begin
      gen_d[s]        = gen_q[s];
      done_time_d[s]  = done_time_q[s];
      notice_gen_d[s] = notice_gen_q[s];
      upd_owed_d[s]   = upd_owed_q[s];
    end
    rsp_result = NRSP_CANCELLED;
    rsp_gen    = '0;
    rsp_time   = '0;
    req_gen    = '0;
    req_armed  = 1'b0;
    req_done   = 1'b0;
    req_time   = '0;

    // slot events
    if (seq_valid) begin
      load_missed_d[seq_slot] = 1'b0;
      if (start_now || commit_now) begin
        run_d[seq_slot]           = 1'b1;
        gen_d[seq_slot]           = gen_next;
        armed_d[seq_slot]         = 1'b0;
        done_d[seq_slot]          = 1'b1;
        done_time_d[seq_slot]     = seq_time;
        notice_d[seq_slot]        = 1'b1;
        notice_failed_d[seq_slot] = 1'b0;
        notice_gen_d[seq_slot]    = gen_next;
      end
      if (start_now) begin
        upd_pend_d[seq_slot] = 1'b0;
        upd_owed_d[seq_slot] = '0;
      end
      if (start_fail) begin
        armed_d[seq_slot]         = 1'b0;
        notice_d[seq_slot]        = 1'b1;
        notice_failed_d[seq_slot] = 1'b1;
        notice_gen_d[seq_slot]    = cur_gen;
        done_time_d[seq_slot]     = seq_time;
      end
      if (prefill || start_now) cfg_sent_d[seq_slot] = 1'b1;
      if (boundary) begin
        upd_pend_d[seq_slot] = 1'b0;
        late_d[seq_slot]     = (cur_owed != '0);
        if (cur_owed != 2'd3) upd_owed_d[seq_slot] = cur_owed + 2'd1;
      end
    end

    // update arrival
    if (upd_hit) begin
      upd_pend_d[upd_slot] = 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        if (upd_slot == SLOT_W'(s) && upd_owed_d[s] != '0) upd_owed_d[s] = upd_owed_d[s] - 2'd1;
      end
    end

    // request
    if (req_hit) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (req_slot == SLOT_W'(s)) begin
          req_gen   = gen_d[s];
          req_armed = armed_d[s];
          req_done  = done_d[s];
          req_time  = done_time_d[s];
        end
      end
      rsp_gen = req_gen;
      unique case (req_kind)
        NREQ_START, NREQ_MODE, NREQ_RETUNE: begin
          armed_d[req_slot]    = 1'b1;
          cfg_sent_d[req_slot] = 1'b0;
          done_d[req_slot]     = 1'b0;
          rsp_result           = NRSP_ARMED;

          // The loaded sample has just passed this slot, so the start fails on its next visit.
          load_missed_d[req_slot] = req_kind == NREQ_START && seq_valid && seq_tload &&
                                    seq_slot == req_slot;
        end
        NREQ_RELEASE: begin
          run_d[req_slot]      = 1'b0;
          armed_d[req_slot]    = 1'b0;
          done_d[req_slot]     = 1'b0;
          upd_pend_d[req_slot] = 1'b0;
          upd_owed_d[req_slot] = '0;
          gen_d[req_slot]      = req_gen + GEN_W'(1);
          rsp_gen              = req_gen + GEN_W'(1);
          rsp_result           = NRSP_RELEASED;
        end
        NREQ_CANCEL: begin
          if (req_armed) begin
            armed_d[req_slot] = 1'b0;
            rsp_result        = NRSP_CANCELLED;
          end else if (req_done) begin
            rsp_result = NRSP_COMMITTED;
            rsp_time   = req_time;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q           <= '0;
      armed_q         <= '0;
      cfg_sent_q      <= '0;
      done_q          <= '0;
      notice_q        <= '0;
      notice_failed_q <= '0;
      upd_pend_q      <= '0;
      late_q          <= '0;
      load_missed_q   <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        gen_q[s]      <= '0;
        upd_owed_q[s] <= '0;
      end
    end else begin
      run_q           <= run_d;
      armed_q         <= armed_d;
      cfg_sent_q      <= cfg_sent_d;
      done_q          <= done_d;
      notice_q        <= notice_d;
      notice_failed_q <= notice_failed_d;
      upd_pend_q      <= upd_pend_d;
      late_q          <= late_d;
      load_missed_q   <= load_missed_d;
      for (int s = 0; s < SLOTS; s++) begin
        gen_q[s]      <= gen_d[s];
        upd_owed_q[s] <= upd_owed_d[s];
      end
    end
  end

  // request and update payloads, answers, and times that only travel with a flag
  always_ff @(posedge clk) begin
    rsp_result_q <= rsp_result;
    rsp_gen_q    <= rsp_gen;
    rsp_time_q   <= rsp_time;
    for (int s = 0; s < SLOTS; s++) begin
      done_time_q[s]  <= done_time_d[s];
      notice_gen_q[s] <= notice_gen_d[s];
    end
    if (req_hit && (req_kind == NREQ_START || req_kind == NREQ_MODE || req_kind == NREQ_RETUNE))
    begin
      arm_kind_q[req_slot] <= req_kind;
      arm_cfg_q[req_slot]  <= req_cfg;
    end
    if (upd_hit) upd_q[upd_slot] <= upd_in;
  end

  assign running       = run_q;
  assign late_pulse    = late_q;
  assign notice_pend   = notice_q;
  assign notice_failed = notice_failed_q;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      notice_gen[s]  = notice_gen_q[s];
      notice_time[s] = done_time_q[s];
    end
  end

  // STAGE 2 REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) s2_q.valid <= 1'b0;
    else s2_q.valid <= seq_valid;
    s2_q.slot        <= seq_slot;
    s2_q.meas        <= seq_meas;
    s2_q.run         <= (seq_valid && cur_run) || start_now;
    s2_q.start       <= start_now;
    s2_q.prefill     <= prefill;
    s2_q.cfg_load    <= cfg_load;
    s2_q.boundary    <= boundary;
    s2_q.commit      <= commit_now;
    s2_q.retune      <= commit_now && (cur_kind == NREQ_RETUNE);
    s2_q.apply       <= apply_now;
    s2_q.begin_integ <= begin_now;
    s2_q.gen         <= gen_next;
    s2_q.slewed_cfg  <= $signed({2'b00, cur.frac}) + ($signed(cur_cfg.slew) <<< 8);
    s2_q.slewed_upd  <= $signed({2'b00, cur.frac}) + ($signed(cur_upd.slew) <<< 8);
    s2_q.epochs_down <= cur.epochs - EPOCH_W'(1);
    s2_q.epochs_up   <= cur.epochs + EPOCH_W'(1);
    s2_q.epochs_up2  <= cur.epochs + EPOCH_W'(2);
    s2_q.state       <= cur;
    s2_q.cfg         <= cur_cfg;
    s2_q.upd         <= cur_upd;
  end


  // STAGE 2: PHASE OF THE SAMPLE
  lao_nco_phase u_phase (
      .s2(s2_q),
      .s3(s3_d)
  );

  always_ff @(posedge clk) begin
    s3_q <= s3_d;
    if (!rst_n) s3_q.valid <= 1'b0;
  end

  // STAGE 3: ADVANCE AND WRITE BACK
  logic   [ FRAC_W-1:0] advanced;
  logic                 at_end;
  logic                 wrap_next;
  logic   [   CARR_W:0] carr_low;
  logic   [CYCLE_W-1:0] cycles;
  logic   [CYCLE_W-1:0] cycles_up;
  logic   [CYCLE_W-1:0] cycles_down;
  logic                 take_pend;
  state_t               next;

  always_comb begin
    advanced       = s3_q.frac + s3_q.rate;
    at_end         = ({1'b0, s3_q.chip} == s3_q.code_len - LEN_W'(1));
    wrap_next      = s3_q.frac_carry && at_end;

    // carrier add split at the cycle count, whose neighbours are formed beside the fraction add
    carr_low       = phase_add(s3_q.carr_acc[CARR_W-1:0], s3_q.carr_freq);
    cycles         = s3_q.carr_acc[CYCLE_W+CARR_W-1:CARR_W];
    cycles_up      = cycles + CYCLE_W'(1);
    cycles_down    = cycles - CYCLE_W'(1);
    unique case ({carr_low[CARR_W], s3_q.carr_freq[CARR_W-1]})
      2'b10:   next.carr_acc = {cycles_up, carr_low[CARR_W-1:0]};
      2'b01:   next.carr_acc = {cycles_down, carr_low[CARR_W-1:0]};
      default: next.carr_acc = {cycles, carr_low[CARR_W-1:0]};
    endcase

    take_pend      = s3_q.align_check && aligned(s3_q.n_pend, s3_q.sec, s3_q.data_en);

    next.carr_freq = s3_q.carr_freq;
    next.chip      = s3_q.frac_carry ? (at_end ? '0 : s3_q.chip + CHIP_W'(1)) : s3_q.chip;
    next.frac      = advanced;
    next.rate      = s3_q.rate;
    next.epoch     = wrap_next;
    next.step      = s3_q.frac_carry;
    next.epochs    = wrap_next ? s3_q.epochs_inc : s3_q.epochs;
    for (int k = 0; k < NUM_CODES; k++) begin
      next.sec[k] = wrap_next ? sec_step(s3_q.sec[k], s3_q.sec_len[k], 1'b1) : s3_q.sec[k];
    end
    next.code_len = s3_q.code_len;
    next.sec_len  = s3_q.sec_len;
    next.n_cur    = take_pend ? s3_q.n_pend : s3_q.n_cur;
    next.n_pend   = s3_q.n_pend;
    next.e_end    = s3_q.e_end;
    if (s3_q.istart) next.e_end = take_pend ? s3_q.e_end_pend : s3_q.e_end_cur;
    next.integ    = s3_q.integ;
    next.first    = s3_q.first;
    next.sec_wipe = s3_q.sec_wipe;
    next.sync     = s3_q.sync;
    next.data_en  = s3_q.data_en;
    next.ratio    = s3_q.ratio;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        state_q[s].integ    <= 1'b0;
        state_q[s].first    <= 1'b0;
        state_q[s].sec_wipe <= 1'b0;
        state_q[s].sync     <= 1'b0;
      end
    end else if (s3_q.valid && s3_q.run) begin
      state_q[s3_q.slot] <= next;
    end
  end

  // measurement latch, the values the sample used
  always_ff @(posedge clk) begin
    if (s3_q.valid && s3_q.meas) begin
      meas_q[s3_q.slot].running     <= s3_q.run;
      meas_q[s3_q.slot].gen         <= s3_q.gen;
      meas_q[s3_q.slot].carr_cycles <= s3_q.carr_acc[CYCLE_W+CARR_W-1:CARR_W];
      meas_q[s3_q.slot].carr_phase  <= s3_q.carr_acc[CARR_W-1:0];
      meas_q[s3_q.slot].carr_freq   <= s3_q.carr_freq;
      meas_q[s3_q.slot].chip        <= s3_q.chip;
      meas_q[s3_q.slot].frac        <= s3_q.frac;
      meas_q[s3_q.slot].code_rate   <= s3_q.rate;
      meas_q[s3_q.slot].epochs      <= s3_q.epochs;
      meas_q[s3_q.slot].sec_idx     <= s3_q.sec;
    end
  end

  always_comb begin
    meas_rd_data = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (meas_rd_slot == SLOT_W'(s)) meas_rd_data = meas_q[s];
    end
  end

  // STAGE 4 AND TICK
  lao_nco_tick u_tick (
      .clk     (clk),
      .rst_n   (rst_n),
      .s3_q    (s3_q),
      .tick    (tick),
      .tick_cfg(tick_cfg)
  );

endmodule
