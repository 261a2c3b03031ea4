// One NCO lane: the three channels of an engine, their commits, updates and ticks.
module lao_nco_lane
  import lao_pkg::*;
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
    output logic      [       1:0] rsp_result,
    output logic      [ GEN_W-1:0] rsp_gen,
    output logic      [TIME_W-1:0] rsp_time,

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

  // Phase and integration state of one channel, as the next sample will see it.
  typedef struct packed {
    logic [CYCLE_W+CARR_W-1:0]          carr_acc;
    logic signed [CARR_W-1:0]           carr_freq;
    logic [CHIP_W-1:0]                  chip;
    logic [FRAC_W-1:0]                  frac;
    logic [RATE_W-1:0]                  rate;
    logic                               epoch;      // next sample starts a code period
    logic                               step;       // chip carry of the last advance
    logic [EPOCH_W-1:0]                 epochs;
    logic [NUM_CODES-1:0][SEC_W-1:0]    sec;
    logic [LEN_W-1:0]                   code_len;
    logic [NUM_CODES-1:0][SECLEN_W-1:0] sec_len;
    logic [NINT_W-1:0]                  n_cur;
    logic [NINT_W-1:0]                  n_pend;
    logic [EPOCH_W-1:0]                 e_end;      // E0 + N
    logic                               integ;
    logic                               first;
    logic                               sec_wipe;
    logic                               sync;
    logic                               data_en;
    logic [RATIO_W-1:0]                 ratio;
  } state_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic              meas;
    logic              run;
    logic              start;
    logic              prefill;
    logic              cfg_load;
    logic              boundary;
    logic              commit;
    logic              retune;
    logic              apply;
    logic              begin_integ;
    logic [GEN_W-1:0]  gen;
    state_t            state;
    chan_cfg_t         cfg;
    upd_t              upd;
  } stage2_t;

  typedef struct packed {
    logic                               valid;
    logic [SLOT_W-1:0]                  slot;
    logic                               meas;
    logic                               run;
    logic                               prefill;
    logic                               cfg_load;
    logic                               boundary;
    logic                               istart;
    logic                               epoch;
    logic signed [2:0]                  chip_step;
    logic [GEN_W-1:0]                   gen;
    logic [CHIP_W-1:0]                  prefill_chip;
    rep_cfg_t                           rep;
    logic [CYCLE_W+CARR_W-1:0]          carr_acc;
    logic signed [CARR_W-1:0]           carr_freq;
    logic [CHIP_W-1:0]                  chip;
    logic [FRAC_W-1:0]                  frac;
    logic [RATE_W-1:0]                  rate;
    logic [EPOCH_W-1:0]                 epochs;
    logic [EPOCH_W-1:0]                 e_start;       // E0 of an integration that starts here
    logic [NUM_CODES-1:0][SEC_W-1:0]    sec;
    logic [LEN_W-1:0]                   code_len;
    logic [NUM_CODES-1:0][SECLEN_W-1:0] sec_len;
    logic [NINT_W-1:0]                  n_cur;
    logic [NINT_W-1:0]                  n_pend;
    logic [EPOCH_W-1:0]                 e_end;
    logic                               integ;
    logic                               first;
    logic                               sec_wipe;
    logic                               sync;
    logic                               data_en;
    logic [RATIO_W-1:0]                 ratio;
  } stage3_t;

  typedef struct packed {
    logic                            valid;
    logic                            run;
    logic                            prefill;
    logic                            cfg_load;
    logic                            boundary;
    logic                            istart;
    logic                            epoch;
    logic signed [2:0]               chip_step;
    logic [GEN_W-1:0]                gen;
    rep_cfg_t                        rep;
    logic [CIDX_W-1:0]               carr_idx;
    logic signed [CARR_W-1:0]        carr_freq;
    logic [CHIP_W-1:0]               chip;
    logic [FRAC_W-1:0]               frac;
    logic [RATE_W-1:0]               rate;
    logic [NUM_CODES-1:0][SEC_W-1:0] sec;
    logic                            integ;
    logic                            first;
    logic                            sec_wipe;
    logic [SCP_W-1:0]                scp_low;    // fraction bits times ratio
    logic [SCP_W-RATIO_W-1:0]        scp_high;   // chip index times ratio, low bits
  } stage4_t;

  function automatic logic aligned(input logic [NINT_W-1:0] n,
                                   input logic [NUM_CODES-1:0][SEC_W-1:0] sec, input logic data_en);
    logic [SEC_W-1:0] mask;
    mask = SEC_W'(n - NINT_W'(1));
    return !data_en || (((sec[CODE_AI] & mask) == '0) && ((sec[CODE_BI] & mask) == '0));
  endfunction

  function automatic logic [SEC_W-1:0] sec_step(input logic [SEC_W-1:0] sec,
                                                input logic [SECLEN_W-1:0] len, input logic up);
    if (up) return ({1'b0, sec} == len - SECLEN_W'(1)) ? '0 : sec + SEC_W'(1);
    return (sec == '0) ? SEC_W'(len - SECLEN_W'(1)) : sec - SEC_W'(1);
  endfunction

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
  stage4_t s4_q;

  // SLOT READ AND EVENTS
  state_t cur;
  chan_cfg_t cur_cfg;
  logic start_wait;
  logic start_now;
  logic start_fail;
  logic prefill;
  logic boundary;
  logic commit_now;
  logic apply_now;
  logic begin_now;
  logic cfg_load;
  logic [GEN_W-1:0] gen_next;

  assign cur = state_q[seq_slot];
  assign cur_cfg = arm_cfg_q[seq_slot];
  assign start_wait = seq_valid && !run_q[seq_slot] && armed_q[seq_slot] &&
                      (arm_kind_q[seq_slot] == NREQ_START);
  assign start_fail = start_wait && seq_tload;
  assign start_now = start_wait && !seq_tload && (seq_time >= cur_cfg.start_time);
  assign prefill = start_wait && !seq_tload && !start_now;
  assign boundary = seq_valid && run_q[seq_slot] && cur.integ && (cur.epochs >= cur.e_end);
  assign commit_now = boundary && armed_q[seq_slot] && (arm_kind_q[seq_slot] != NREQ_START);
  assign apply_now  = boundary && !commit_now && upd_pend_q[seq_slot] &&
                      (upd_q[seq_slot].gen == gen_q[seq_slot]);
  assign begin_now = seq_valid && run_q[seq_slot] && !cur.integ && cur.epoch && aligned(
      cur.n_cur, cur.sec, cur.data_en
  );
  assign cfg_load = ((prefill || start_now) && !cfg_sent_q[seq_slot]) || commit_now;
  assign gen_next = gen_q[seq_slot] + GEN_W'(start_now || commit_now);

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

  always_comb begin
    run_d           = run_q;
    armed_d         = armed_q;
    cfg_sent_d      = cfg_sent_q;
    done_d          = done_q;
    notice_d        = notice_q & ~notice_clear;
    notice_failed_d = notice_failed_q;
    upd_pend_d      = upd_pend_q;
    late_d          = '0;
    for (int s = 0; s < SLOTS; s++) begin
      gen_d[s]        = gen_q[s];
      done_time_d[s]  = done_time_q[s];
      notice_gen_d[s] = notice_gen_q[s];
      upd_owed_d[s]   = upd_owed_q[s];
    end
    rsp_result = NRSP_CANCELLED;
    rsp_gen    = '0;
    rsp_time   = '0;

    // slot events
    if (seq_valid) begin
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
        notice_gen_d[seq_slot]    = gen_q[seq_slot];
        done_time_d[seq_slot]     = seq_time;
      end
      if (prefill || start_now) cfg_sent_d[seq_slot] = 1'b1;
      if (boundary) begin
        upd_pend_d[seq_slot] = 1'b0;
        late_d[seq_slot]     = (upd_owed_q[seq_slot] != '0);
        if (upd_owed_q[seq_slot] != 2'd3) upd_owed_d[seq_slot] = upd_owed_q[seq_slot] + 2'd1;
      end
    end

    // update arrival
    if (upd_hit) begin
      upd_pend_d[upd_slot] = 1'b1;
      if (upd_owed_d[upd_slot] != '0) upd_owed_d[upd_slot] = upd_owed_d[upd_slot] - 2'd1;
    end

    // request
    if (req_hit) begin
      rsp_gen = gen_d[req_slot];
      unique case (req_kind)
        NREQ_START, NREQ_MODE, NREQ_RETUNE: begin
          armed_d[req_slot]    = 1'b1;
          cfg_sent_d[req_slot] = 1'b0;
          done_d[req_slot]     = 1'b0;
          rsp_result           = NRSP_ARMED;
        end
        NREQ_RELEASE: begin
          run_d[req_slot]      = 1'b0;
          armed_d[req_slot]    = 1'b0;
          done_d[req_slot]     = 1'b0;
          upd_pend_d[req_slot] = 1'b0;
          upd_owed_d[req_slot] = '0;
          gen_d[req_slot]      = gen_d[req_slot] + GEN_W'(1);
          rsp_gen              = gen_d[req_slot];
          rsp_result           = NRSP_RELEASED;
        end
        NREQ_CANCEL: begin
          if (armed_d[req_slot]) begin
            armed_d[req_slot] = 1'b0;
            rsp_result        = NRSP_CANCELLED;
          end else if (done_d[req_slot]) begin
            rsp_result = NRSP_COMMITTED;
            rsp_time   = done_time_d[req_slot];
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
      for (int s = 0; s < SLOTS; s++) begin
        gen_q[s]      <= gen_d[s];
        upd_owed_q[s] <= upd_owed_d[s];
      end
    end
  end

  // request and update payloads, and times that only travel with a flag
  always_ff @(posedge clk) begin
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
    s2_q.run         <= (seq_valid && run_q[seq_slot]) || start_now;
    s2_q.start       <= start_now;
    s2_q.prefill     <= prefill;
    s2_q.cfg_load    <= cfg_load;
    s2_q.boundary    <= boundary;
    s2_q.commit      <= commit_now;
    s2_q.retune      <= commit_now && (arm_kind_q[seq_slot] == NREQ_RETUNE);
    s2_q.apply       <= apply_now;
    s2_q.begin_integ <= begin_now;
    s2_q.gen         <= gen_next;
    s2_q.state       <= cur;
    s2_q.cfg         <= cur_cfg;
    s2_q.upd         <= upd_q[seq_slot];
  end

  // STAGE 2: PHASE OF THE SAMPLE
  state_t                                 base;
  logic signed [   SLEW_W-1:0]            slew;
  logic signed [   FRAC_W+1:0]            slewed;
  logic signed [          1:0]            chip_carry;
  logic        [   CHIP_W-1:0]            chip_up;
  logic        [   CHIP_W-1:0]            chip_down;
  logic        [   CHIP_W-1:0]            chip_s;
  logic                                   wrap_up;
  logic                                   wrap_down;
  logic        [  EPOCH_W-1:0]            epochs_up;
  logic        [  EPOCH_W-1:0]            epochs_down;
  logic        [NUM_CODES-1:0][SEC_W-1:0] sec_w;
  logic        [NUM_CODES-1:0][SEC_W-1:0] sec_s;
  logic        [NUM_CODES-1:0][  SEC_W:0] sec_sum;
  logic                                   sync_apply;
  logic                                   sync_s;
  logic                                   wipe_s;
  logic                                   data_en_s;
  logic        [   NINT_W-1:0]            n_pend_s;
  logic        [   NINT_W-1:0]            n_cur_s;
  rep_cfg_t                               rep_s;
  stage3_t                                s3_d;

  always_comb begin
    base = s2_q.state;
    if (s2_q.start) begin
      base.carr_acc  = {CYCLE_W'(0), s2_q.cfg.carr_phase};
      base.carr_freq = s2_q.cfg.carr_freq;
      base.chip      = s2_q.cfg.code_chip;
      base.frac      = s2_q.cfg.code_frac;
      base.rate      = s2_q.cfg.code_rate;
      base.epoch     = 1'b0;
      base.step      = 1'b0;
      base.epochs    = '0;
      base.sec       = s2_q.cfg.sec_valid ? s2_q.cfg.sec_phase : '0;
      base.code_len  = s2_q.cfg.rep.code_len;
      base.sec_len   = s2_q.cfg.rep.sec_len;
      base.integ     = 1'b0;
      base.first     = 1'b1;
      base.sec_wipe  = s2_q.cfg.sec_valid;
      base.sync      = s2_q.cfg.sync_en && !s2_q.cfg.sec_valid;
      base.data_en   = s2_q.cfg.data_en;
      base.ratio     = s2_q.cfg.rep.ratio;
      base.n_pend    = s2_q.cfg.n_int;
      base.n_cur     = base.sync ? NINT_W'(1) : s2_q.cfg.n_int;
    end

    // rates in force from this sample
    if (s2_q.retune) begin
      base.carr_freq = s2_q.cfg.carr_freq;
      base.rate      = s2_q.cfg.code_rate;
    end else if (s2_q.apply) begin
      base.carr_freq = s2_q.upd.carr_freq;
      base.rate      = s2_q.upd.code_rate;
    end
    if (s2_q.apply && s2_q.upd.half_cycle) base.carr_acc = base.carr_acc + (64'd1 << (CARR_W - 1));

    // slew on the extended phase
    slew = '0;
    if (s2_q.retune) slew = s2_q.cfg.slew;
    else if (s2_q.apply) slew = s2_q.upd.slew;
    slewed     = $signed({2'b00, base.frac}) + ($signed(slew) <<< 8);
    chip_carry = slewed[FRAC_W+1:FRAC_W];
    chip_up    = ({1'b0, base.chip} == base.code_len - LEN_W'(1)) ? '0 : base.chip + CHIP_W'(1);
    chip_down  = (base.chip == '0) ? CHIP_W'(base.code_len - LEN_W'(1)) : base.chip - CHIP_W'(1);
    wrap_up    = (chip_carry == 2'sd1) && ({1'b0, base.chip} == base.code_len - LEN_W'(1));
    wrap_down  = (chip_carry == -2'sd1) && (base.chip == '0);
    unique case (chip_carry)
      2'sd1:   chip_s = chip_up;
      -2'sd1:  chip_s = chip_down;
      default: chip_s = base.chip;
    endcase

    // both neighbours of the count are formed beside the slew add, so only a select follows it
    epochs_up   = base.epochs + EPOCH_W'(1);
    epochs_down = base.epochs - EPOCH_W'(1);

    // secondary indices follow the wraps, then the sync adjustment
    // a sync report only counts while the channel is still searching for the secondary phase
    sync_apply  = s2_q.apply && s2_q.upd.sync && base.sync;
    for (int k = 0; k < NUM_CODES; k++) begin
      sec_w[k] = base.sec[k];
      if (wrap_up) sec_w[k] = sec_step(base.sec[k], base.sec_len[k], 1'b1);
      if (wrap_down) sec_w[k] = sec_step(base.sec[k], base.sec_len[k], 1'b0);
      sec_sum[k] = {1'b0, sec_w[k]} + {1'b0, s2_q.upd.sec_adj[k]};
      sec_s[k]   = sec_w[k];
      if (sync_apply) begin
        sec_s[k] = (sec_sum[k] >= (SEC_W + 1)'(base.sec_len[k])) ?
            SEC_W'(sec_sum[k] - (SEC_W + 1)'(base.sec_len[k])) : SEC_W'(sec_sum[k]);
      end
    end

    // integration settings after this sample
    sync_s    = sync_apply ? 1'b0 : base.sync;
    wipe_s    = sync_apply ? 1'b1 : base.sec_wipe;
    data_en_s = s2_q.commit ? s2_q.cfg.data_en : base.data_en;
    n_pend_s  = s2_q.commit ? s2_q.cfg.n_int : base.n_pend;
    n_cur_s   = base.n_cur;
    if (s2_q.boundary && !sync_s && aligned(n_pend_s, sec_s, data_en_s)) n_cur_s = n_pend_s;

    rep_s = s2_q.cfg.rep;
    if (!s2_q.start && !s2_q.prefill) begin
      rep_s.code_len = base.code_len;
      rep_s.sec_len  = base.sec_len;
    end

    s3_d.valid = s2_q.valid;
    s3_d.slot = s2_q.slot;
    s3_d.meas = s2_q.meas;
    s3_d.run = s2_q.run;
    s3_d.prefill = s2_q.prefill;
    s3_d.cfg_load = s2_q.cfg_load;
    s3_d.boundary = s2_q.boundary;
    s3_d.istart = s2_q.boundary || s2_q.begin_integ;
    // a backward slew across the wrap moves the sample back into the old code period
    s3_d.epoch = base.epoch && !wrap_down;
    s3_d.chip_step = s2_q.start ? 3'sd0 :
        $signed({2'b00, base.step}) + $signed({chip_carry[1], chip_carry});
    s3_d.gen = s2_q.gen;
    s3_d.prefill_chip = s2_q.cfg.code_chip;
    s3_d.rep = rep_s;
    s3_d.carr_acc = base.carr_acc;
    s3_d.carr_freq = base.carr_freq;
    s3_d.chip = chip_s;
    s3_d.frac = slewed[FRAC_W-1:0];
    s3_d.rate = base.rate;
    s3_d.epochs = wrap_up ? epochs_up : (wrap_down ? epochs_down : base.epochs);
    s3_d.e_start = base.epochs;
    s3_d.sec = sec_s;
    s3_d.code_len = base.code_len;
    s3_d.sec_len = base.sec_len;
    s3_d.n_cur = n_cur_s;
    s3_d.n_pend = n_pend_s;
    s3_d.e_end = base.e_end;
    s3_d.integ = base.integ || s2_q.begin_integ;
    s3_d.first = s2_q.commit ? 1'b1 : (s2_q.boundary ? 1'b0 : base.first);
    s3_d.sec_wipe = wipe_s;
    s3_d.sync = sync_s;
    s3_d.data_en = data_en_s;
    s3_d.ratio = s2_q.commit ? s2_q.cfg.rep.ratio : base.ratio;
  end

  always_ff @(posedge clk) begin
    s3_q <= s3_d;
    if (!rst_n) s3_q.valid <= 1'b0;
  end

  // STAGE 3: ADVANCE AND WRITE BACK
  logic   [   FRAC_W:0] advanced;
  logic                 at_end;
  logic                 wrap_next;
  logic   [EPOCH_W-1:0] epochs_next;
  state_t               next;

  always_comb begin
    advanced       = {1'b0, s3_q.frac} + {1'b0, s3_q.rate};
    epochs_next    = s3_q.epochs + EPOCH_W'(1);
    at_end         = ({1'b0, s3_q.chip} == s3_q.code_len - LEN_W'(1));
    wrap_next      = advanced[FRAC_W] && at_end;

    next.carr_acc  = s3_q.carr_acc + {{CYCLE_W{s3_q.carr_freq[CARR_W-1]}}, s3_q.carr_freq};
    next.carr_freq = s3_q.carr_freq;
    next.chip      = advanced[FRAC_W] ? (at_end ? '0 : s3_q.chip + CHIP_W'(1)) : s3_q.chip;
    next.frac      = advanced[FRAC_W-1:0];
    next.rate      = s3_q.rate;
    next.epoch     = wrap_next;
    next.step      = advanced[FRAC_W];
    next.epochs    = wrap_next ? epochs_next : s3_q.epochs;
    for (int k = 0; k < NUM_CODES; k++) begin
      next.sec[k] = wrap_next ? sec_step(s3_q.sec[k], s3_q.sec_len[k], 1'b1) : s3_q.sec[k];
    end
    next.code_len = s3_q.code_len;
    next.sec_len  = s3_q.sec_len;
    next.n_cur    = s3_q.n_cur;
    next.n_pend   = s3_q.n_pend;
    next.e_end    = s3_q.istart ? s3_q.e_start + EPOCH_W'(s3_q.n_cur) : s3_q.e_end;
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

  assign meas_rd_data = meas_q[meas_rd_slot];

  // STAGE 4: SUBCARRIER PRODUCT
  // Only the low 12 bits of chip x ratio reach the 28-bit phase, so that partial product is cut
  // to a 12 x 12 multiply.
  localparam int unsigned HIGH_W = SCP_W - RATIO_W;

  logic [ SCP_W-1:0] product_low;
  logic [HIGH_W-1:0] product_high;

  assign product_low  = {{(SCP_W - RATIO_W){1'b0}}, s3_q.frac[FRAC_W-1-:RATIO_W]} *
                        {{(SCP_W - RATIO_W){1'b0}}, s3_q.ratio};
  assign product_high = s3_q.chip[HIGH_W-1:0] * s3_q.ratio[HIGH_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) s4_q.valid <= 1'b0;
    else s4_q.valid <= s3_q.valid;
    s4_q.run       <= s3_q.run;
    s4_q.prefill   <= s3_q.prefill;
    s4_q.cfg_load  <= s3_q.cfg_load;
    s4_q.boundary  <= s3_q.boundary;
    s4_q.istart    <= s3_q.istart;
    s4_q.epoch     <= s3_q.epoch;
    s4_q.chip_step <= s3_q.chip_step;
    s4_q.gen       <= s3_q.gen;
    s4_q.rep       <= s3_q.rep;
    s4_q.carr_idx  <= s3_q.carr_acc[CARR_W-1-:CIDX_W];
    s4_q.carr_freq <= s3_q.carr_freq;
    s4_q.chip      <= s3_q.prefill ? s3_q.prefill_chip : s3_q.chip;
    s4_q.frac      <= s3_q.frac;
    s4_q.rate      <= s3_q.rate;
    s4_q.sec       <= s3_q.sec;
    s4_q.integ     <= s3_q.integ;
    s4_q.first     <= s3_q.first;
    s4_q.sec_wipe  <= s3_q.sec_wipe;
    s4_q.scp_low   <= product_low;
    s4_q.scp_high  <= product_high;
  end

  // TICK REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick <= '0;
    end else begin
      tick <= '0;
      if (s4_q.valid) tick.gen <= s4_q.gen;
      tick.prefill  <= s4_q.valid && s4_q.prefill;
      tick.cfg_load <= s4_q.valid && s4_q.cfg_load;
      if (s4_q.valid && s4_q.prefill) tick.chip <= s4_q.chip;
      if (s4_q.valid && s4_q.run) begin
        tick.run       <= 1'b1;
        tick.chip      <= s4_q.chip;
        tick.frac      <= s4_q.frac;
        tick.scp       <= s4_q.scp_low + {s4_q.scp_high, 16'd0};
        tick.chip_step <= s4_q.chip_step;
        tick.epoch     <= s4_q.epoch;
        tick.sec_idx   <= s4_q.sec;
        tick.sec_wipe  <= s4_q.sec_wipe;
        tick.carr_idx  <= s4_q.carr_idx;
        tick.acc       <= s4_q.integ;
        tick.istart    <= s4_q.istart;
        tick.dump      <= s4_q.boundary;
        tick.first     <= s4_q.first;
        tick.carr_freq <= s4_q.carr_freq;
        tick.code_rate <= s4_q.rate;
      end
    end
  end

  always_ff @(posedge clk) tick_cfg <= s4_q.rep;

endmodule
