// Unit testbench of lao_nco against its own model of the NCO arithmetic and command rules.
module tb_nco;
  import lao_pkg::*;

`ifdef NCO_ENGINES
  localparam int unsigned NUM_ENGINES = `NCO_ENGINES;
`else
  localparam int unsigned NUM_ENGINES = 8;
`endif
  localparam int unsigned NUM_CHANNELS = SLOTS * NUM_ENGINES;
  localparam bit LONG_CODES = NUM_CHANNELS > 17;  // channels 4 and 17 run L = 10230
  localparam int REQ_TO_TICK = 4;  // slot cycle to tick, so a request of cycle r first shows at r + 5
  localparam int POP_TO_SLOT = 5;

  int unsigned seed = 1;
  int          run_cycles = 600000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  always #5 clk = ~clk;

  lao_sample_if smp ();
  lao_slot_if #(.NUM_ENGINES(NUM_ENGINES)) slot ();
  lao_nco_ctl_if ctl ();
  lao_upd_if upd ();

  lao_nco #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .smp_in  (smp),
      .slot_out(slot),
      .ctl     (ctl),
      .upd     (upd)
  );

  // ERROR COUNTING
  int errors = 0;
  int checks = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endfunction

  function automatic int unsigned rnd(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // STIMULUS STATE
  typedef struct {
    smp_t smp;
    bit   meas;
    bit   tload;
  } sample_t;

  typedef struct {
    longint unsigned time_at;
    smp_t            smp;
    bit              meas;
    bit              tload;
    int              pop_cycle;
  } issued_t;

  typedef struct {
    int       cycle;
    nco_req_t req;
  } req_rec_t;

  typedef struct {
    int   cycle;
    upd_t upd;
  } upd_rec_t;

  sample_t fifo[$];
  issued_t issued[$];
  req_rec_t req_hist[$];
  upd_rec_t upd_hist[$];
  upd_rec_t upd_sched[$];
  longint unsigned time_counter = 0;
  logic [TIME_W-1:0] tload_value = '0;
  int cycle = 0;
  int density = 40;
  int samples_to_meas = 150;
  int meas_gap = MEAS_HOLDOFF;
  int samples_to_tload = 4000;
  int meas_read_from = -1;
  int meas_done_cycle = -1;
  longint unsigned meas_done_time;
  logic [2:0][MAX_CHANNELS-1:0] running_hist = '0;
  bit quiet = 1'b0;
  int long_channels[2] = '{4, 17};

  // MODEL STATE
  // The code phase is kept as one position in 2^-32 chip, so slews and wraps are plain adds.
  bit m_run[NUM_CHANNELS];
  logic [GEN_W-1:0] m_gen[NUM_CHANNELS];
  bit m_armed[NUM_CHANNELS];
  bit m_load_missed[NUM_CHANNELS];  // start taken in the cycle the loaded sample passed its slot
  int m_load_cycle[NUM_CHANNELS] = '{default: -1};  // slot cycle of the last loaded sample
  logic [2:0] m_kind[NUM_CHANNELS];
  chan_cfg_t m_cfg[NUM_CHANNELS];
  bit m_cfg_sent[NUM_CHANNELS];
  bit m_done[NUM_CHANNELS];
  longint unsigned m_done_time[NUM_CHANNELS];
  bit m_upd_pend[NUM_CHANNELS];
  upd_t m_upd[NUM_CHANNELS];
  int m_owed[NUM_CHANNELS];
  longint m_pos[NUM_CHANNELS];
  longint unsigned m_rate[NUM_CHANNELS];
  logic signed [CARR_W-1:0] m_freq[NUM_CHANNELS];
  logic [63:0] m_carr[NUM_CHANNELS];
  longint m_epochs[NUM_CHANNELS];
  int m_sec[NUM_CHANNELS][NUM_CODES];
  int m_len[NUM_CHANNELS];
  int m_sec_len[NUM_CHANNELS][NUM_CODES];
  bit m_epoch[NUM_CHANNELS];
  int m_step[NUM_CHANNELS];
  int m_n[NUM_CHANNELS];
  int m_n_pend[NUM_CHANNELS];
  longint m_e0[NUM_CHANNELS];
  bit m_integ[NUM_CHANNELS];
  bit m_first[NUM_CHANNELS];
  bit m_wipe[NUM_CHANNELS];
  bit m_sync[NUM_CHANNELS];
  bit m_data_en[NUM_CHANNELS];
  logic [RATIO_W-1:0] m_ratio[NUM_CHANNELS];
  meas_t m_latch[NUM_CHANNELS];
  int m_last_bnd[NUM_CHANNELS];
  int m_bnd_gap[NUM_CHANNELS];
  int m_start_cyc[NUM_CHANNELS];
  logic [GEN_W-1:0] m_dump_gen[NUM_CHANNELS];

  // expected and seen notices, answers and late pulses
  nco_commit_t exp_commit[NUM_CHANNELS][$];
  nco_commit_t got_commit[NUM_CHANNELS][$];
  int exp_late[NUM_CHANNELS][$];
  int got_late[NUM_CHANNELS][$];
  nco_rsp_t exp_rsp[$];
  nco_rsp_t got_rsp[$];
  int got_rsp_cycle[$];
  int exp_rsp_cycle[$];

  // COVERAGE
  typedef enum int {
    CV_CANCEL_SAME_CYCLE,
    CV_CANCEL_COMMITTED,
    CV_CANCEL_WITHDRAWN,
    CV_CANCEL_NOTHING,
    CV_COMMIT_BEATS_UPDATE,
    CV_STALE_DROPPED,
    CV_LATE,
    CV_UPDATE_AT_BOUNDARY,
    CV_TLOAD_FAIL,
    CV_MEAS_EPOCH,
    CV_MEAS_BOUNDARY,
    CV_SLEW_FWD_LONG,
    CV_SLEW_BACK_LONG,
    CV_SLEW_FWD_L1,
    CV_SLEW_BACK_L1,
    CV_SLEW_BACK_WRAP,
    CV_SYNC,
    CV_N_SWITCH,
    CV_START_PAST,
    CV_RETUNE,
    CV_MODE,
    CV_RELEASE_RUNNING,
    CV_HALF_CYCLE,
    CV_DOUBLE_STEP,
    CV_EPOCH_WITHDRAWN,
    CV_NUM
  } cover_e;
  int cover_count[CV_NUM];
  // requests to a channel from 3 cycles before to 3 cycles after its boundary, per kind
  bit near_boundary[8][7];
  int last_req_cycle[NUM_CHANNELS][8];

  function automatic bit aligned(input int n, input int sec0, input int sec2, input bit data_en);
    return !data_en || ((sec0 % n) == 0 && (sec2 % n) == 0);
  endfunction

  function automatic void sec_move(input int ch, input int by);
    for (int k = 0; k < NUM_CODES; k++) begin
      m_sec[ch][k] = (m_sec[ch][k] + by + 2 * m_sec_len[ch][k]) % m_sec_len[ch][k];
    end
  endfunction

  // MODEL OF ONE SAMPLE IN ONE CHANNEL
  function automatic void model_sample(input int ch, input longint unsigned t, input bit tload,
                                       input bit meas, input int p1_cycle, output tick_t tk,
                                       output rep_cfg_t cf, output bit check_cfg);
    bit     boundary;
    bit     begin_integ;
    bit     commit;
    longint slew;
    longint old_pos;
    int     slew_chips;
    bit     back_wrap;
    bit     missed;
    tk        = '0;
    cf        = '0;
    check_cfg = 1'b0;

    // armed start: load, drop on a time load, or prefill
    if (tload) m_load_cycle[ch] = p1_cycle;
    missed = m_load_missed[ch];
    m_load_missed[ch] = 1'b0;
    if (!m_run[ch] && m_armed[ch] && m_kind[ch] == NREQ_START) begin
      if (tload || missed) begin
        m_armed[ch] = 1'b0;
        exp_commit[ch].push_back('{chan: CHAN_W'(ch), gen: m_gen[ch], failed: 1'b1, time_at: t
                                 });
        cover_count[CV_TLOAD_FAIL]++;
      end else if (t >= m_cfg[ch].start_time) begin
        if (!m_cfg_sent[ch]) begin
          tk.cfg_load = 1'b1;
          cf          = m_cfg[ch].rep;
          check_cfg   = 1'b1;
        end
        m_cfg_sent[ch] = 1'b1;
        m_armed[ch]    = 1'b0;
        m_run[ch]      = 1'b1;
        m_gen[ch]++;
        m_done[ch]      = 1'b1;
        m_done_time[ch] = t;
        exp_commit[ch].push_back('{chan: CHAN_W'(ch), gen: m_gen[ch], failed: 1'b0, time_at: t
                                 });
        m_len[ch] = (m_cfg[ch].rep.code_len == 0) ? 32768 : int'(m_cfg[ch].rep.code_len);
        m_pos[ch] = (longint'(m_cfg[ch].code_chip) <<< 32) + longint'(m_cfg[ch].code_frac);
        m_rate[ch] = m_cfg[ch].code_rate;
        m_freq[ch] = m_cfg[ch].carr_freq;
        m_carr[ch] = {32'd0, m_cfg[ch].carr_phase};
        m_epochs[ch] = 0;
        for (int k = 0; k < NUM_CODES; k++) begin
          m_sec_len[ch][k] = int'(m_cfg[ch].rep.sec_len[k]);
          m_sec[ch][k]     = m_cfg[ch].sec_valid ? int'(m_cfg[ch].sec_phase[k]) : 0;
        end
        m_epoch[ch]     = 1'b0;
        m_step[ch]      = 0;
        m_sync[ch]      = m_cfg[ch].sync_en && !m_cfg[ch].sec_valid;
        m_wipe[ch]      = m_cfg[ch].sec_valid;
        m_n_pend[ch]    = int'(m_cfg[ch].n_int);
        m_n[ch]         = m_sync[ch] ? 1 : m_n_pend[ch];
        m_data_en[ch]   = m_cfg[ch].data_en;
        m_ratio[ch]     = m_cfg[ch].rep.ratio;
        m_integ[ch]     = 1'b0;
        m_first[ch]     = 1'b1;
        m_upd_pend[ch]  = 1'b0;
        m_owed[ch]      = 0;
        m_start_cyc[ch] = p1_cycle;
      end else begin
        tk.prefill = 1'b1;
        tk.chip    = m_cfg[ch].code_chip;
        if (!m_cfg_sent[ch]) begin
          tk.cfg_load = 1'b1;
          cf          = m_cfg[ch].rep;
          check_cfg   = 1'b1;
        end
        m_cfg_sent[ch] = 1'b1;
      end
    end

    if (!m_run[ch]) begin
      tk.gen = m_gen[ch];
      if (meas) begin
        m_latch[ch]         = '0;
        m_latch[ch].running = 1'b0;
        m_latch[ch].gen     = m_gen[ch];
      end
      return;
    end

    // boundary, commit and update
    boundary = m_integ[ch] && (m_epochs[ch] >= m_e0[ch] + m_n[ch]);
    begin_integ = !m_integ[ch] && m_epoch[ch] &&
        aligned(m_n[ch], m_sec[ch][CODE_AI], m_sec[ch][CODE_BI], m_data_en[ch]);
    slew = 0;
    back_wrap = 1'b0;
    if (boundary) begin
      for (int kind = 0; kind < 8; kind++) begin
        int offset;
        offset = p1_cycle - last_req_cycle[ch][kind];
        if (offset >= 0 && offset <= 3) near_boundary[kind][3-offset] = 1'b1;
      end
      if (m_bnd_gap[ch] < 0) m_bnd_gap[ch] = 40;
      else m_bnd_gap[ch] = p1_cycle - m_last_bnd[ch];
      m_last_bnd[ch] = p1_cycle;
      if (m_owed[ch] > 0) begin
        exp_late[ch].push_back(p1_cycle + 1);
        cover_count[CV_LATE]++;
      end
      if (m_owed[ch] < 3) m_owed[ch]++;
      m_dump_gen[ch] = m_gen[ch];

      commit = m_armed[ch] && m_kind[ch] != NREQ_START;
      if (commit) begin
        if (m_upd_pend[ch]) cover_count[CV_COMMIT_BEATS_UPDATE]++;
        m_armed[ch] = 1'b0;
        m_gen[ch]++;
        m_done[ch]      = 1'b1;
        m_done_time[ch] = t;
        exp_commit[ch].push_back('{chan: CHAN_W'(ch), gen: m_gen[ch], failed: 1'b0, time_at: t
                                 });
        m_n_pend[ch]  = int'(m_cfg[ch].n_int);
        m_data_en[ch] = m_cfg[ch].data_en;
        m_ratio[ch]   = m_cfg[ch].rep.ratio;
        m_first[ch]   = 1'b1;
        tk.cfg_load   = 1'b1;
        cf            = m_cfg[ch].rep;
        cf.code_len   = LEN_W'(m_len[ch]);
        for (int k = 0; k < NUM_CODES; k++) cf.sec_len[k] = SECLEN_W'(m_sec_len[ch][k]);
        check_cfg = 1'b1;
        if (m_kind[ch] == NREQ_RETUNE) begin
          m_freq[ch] = m_cfg[ch].carr_freq;
          m_rate[ch] = m_cfg[ch].code_rate;
          slew       = longint'(m_cfg[ch].slew);
          cover_count[CV_RETUNE]++;
        end else begin
          cover_count[CV_MODE]++;
        end
      end else begin
        m_first[ch] = 1'b0;
        if (m_upd_pend[ch] && m_upd[ch].gen != m_gen[ch]) cover_count[CV_STALE_DROPPED]++;
        if (m_upd_pend[ch] && m_upd[ch].gen == m_gen[ch]) begin
          m_freq[ch] = m_upd[ch].carr_freq;
          m_rate[ch] = m_upd[ch].code_rate;
          slew       = longint'(m_upd[ch].slew);
          if (m_upd[ch].half_cycle) begin
            m_carr[ch] = m_carr[ch] + (64'd1 << 31);
            cover_count[CV_HALF_CYCLE]++;
          end
        end
      end

      // E0 is the boundary's count before the slew
      m_e0[ch] = m_epochs[ch];
      old_pos = m_pos[ch];
      m_pos[ch] = m_pos[ch] + slew * 256;
      slew_chips = int'((m_pos[ch] >>> 32) - (old_pos >>> 32));
      if (m_pos[ch] < 0) begin
        m_pos[ch] += longint'(m_len[ch]) <<< 32;
        m_epochs[ch]--;
        sec_move(ch, -1);
        cover_count[CV_SLEW_BACK_WRAP]++;
        back_wrap = 1'b1;
        if (m_epoch[ch]) cover_count[CV_EPOCH_WITHDRAWN]++;
      end else if (m_pos[ch] >= (longint'(m_len[ch]) <<< 32)) begin
        m_pos[ch] -= longint'(m_len[ch]) <<< 32;
        m_epochs[ch]++;
        sec_move(ch, 1);
      end
      if (slew > 0 && m_len[ch] == 10230) cover_count[CV_SLEW_FWD_LONG]++;
      if (slew < 0 && m_len[ch] == 10230) cover_count[CV_SLEW_BACK_LONG]++;
      if (slew > 0 && m_len[ch] == 1) cover_count[CV_SLEW_FWD_L1]++;
      if (slew < 0 && m_len[ch] == 1) cover_count[CV_SLEW_BACK_L1]++;
      m_step[ch] += slew_chips;
      if (m_step[ch] == 2) cover_count[CV_DOUBLE_STEP]++;

      if (!commit && m_upd_pend[ch] && m_upd[ch].gen == m_gen[ch] && m_upd[ch].sync &&
          m_sync[ch]) begin
        for (int k = 0; k < NUM_CODES; k++) begin
          m_sec[ch][k] = (m_sec[ch][k] + int'(m_upd[ch].sec_adj[k])) % m_sec_len[ch][k];
        end
        m_wipe[ch] = 1'b1;
        m_sync[ch] = 1'b0;
        cover_count[CV_SYNC]++;
      end
      m_upd_pend[ch] = 1'b0;

      if (!m_sync[ch] && m_n[ch] != m_n_pend[ch] && aligned(
              m_n_pend[ch], m_sec[ch][CODE_AI], m_sec[ch][CODE_BI], m_data_en[ch]
          )) begin
        m_n[ch] = m_n_pend[ch];
        cover_count[CV_N_SWITCH]++;
      end
    end
    if (begin_integ) begin
      m_integ[ch] = 1'b1;
      m_e0[ch]    = m_epochs[ch];
    end

    // the tick
    tk.run = 1'b1;
    tk.chip = CHIP_W'(m_pos[ch] >>> 32);
    tk.frac = m_pos[ch][31:0];
    tk.scp       = SCP_W'(((longint'(tk.chip) <<< 16) + longint'(tk.frac[31:16])) *
                          longint'(m_ratio[ch]));
    tk.chip_step = 3'(m_step[ch]);
    tk.epoch = m_epoch[ch] && !back_wrap;
    for (int k = 0; k < NUM_CODES; k++) tk.sec_idx[k] = SEC_W'(m_sec[ch][k]);
    tk.sec_wipe  = m_wipe[ch];
    tk.carr_idx  = m_carr[ch][31:28];
    tk.acc       = m_integ[ch];
    tk.istart    = boundary || begin_integ;
    tk.dump      = boundary;
    tk.first     = m_first[ch];
    tk.gen       = m_gen[ch];
    tk.carr_freq = m_freq[ch];
    tk.code_rate = m_rate[ch];

    if (meas) begin
      m_latch[ch].running     = 1'b1;
      m_latch[ch].gen         = m_gen[ch];
      m_latch[ch].carr_cycles = m_carr[ch][63:32];
      m_latch[ch].carr_phase  = m_carr[ch][31:0];
      m_latch[ch].carr_freq   = m_freq[ch];
      m_latch[ch].chip        = tk.chip;
      m_latch[ch].frac        = tk.frac;
      m_latch[ch].code_rate   = m_rate[ch];
      m_latch[ch].epochs      = EPOCH_W'(m_epochs[ch]);
      m_latch[ch].sec_idx     = tk.sec_idx;
      if (m_epoch[ch]) cover_count[CV_MEAS_EPOCH]++;
      if (boundary) cover_count[CV_MEAS_BOUNDARY]++;
    end

    // advance to the next sample
    old_pos     = m_pos[ch];
    m_pos[ch]   = m_pos[ch] + longint'(m_rate[ch]);
    m_step[ch]  = int'((m_pos[ch] >>> 32) - (old_pos >>> 32));
    m_epoch[ch] = 1'b0;
    if (m_pos[ch] >= (longint'(m_len[ch]) <<< 32)) begin
      m_pos[ch] -= longint'(m_len[ch]) <<< 32;
      m_epochs[ch]++;
      sec_move(ch, 1);
      m_epoch[ch] = 1'b1;
    end
    m_carr[ch] = m_carr[ch] + {{32{m_freq[ch][31]}}, m_freq[ch]};
  endfunction

  // MODEL OF A REQUEST, AFTER THE SAMPLES OF ITS CYCLE
  function automatic nco_rsp_t model_request(input nco_req_t req, input int cycle);
    nco_rsp_t rsp;
    int       ch;
    ch                           = int'(req.chan);
    rsp                          = '0;
    rsp.chan                     = req.chan;
    rsp.result                   = NRSP_CANCELLED;
    rsp.gen                      = m_gen[ch];
    last_req_cycle[ch][req.kind] = cycle;
    // a running channel whose next sample is a boundary, met in the cycles before it
    if (m_run[ch] && m_integ[ch] && m_epochs[ch] >= m_e0[ch] + m_n[ch]) begin
      foreach (issued[i]) begin
        int p1;
        p1 = issued[i].pop_cycle + 1 + (ch % SLOTS);
        if (p1 > cycle) begin
          if (p1 - cycle <= 3) near_boundary[req.kind][3-(p1-cycle)] = 1'b1;
          break;
        end
      end
    end
    if (cycle - m_last_bnd[ch] >= 0 && cycle - m_last_bnd[ch] <= 3) begin
      near_boundary[req.kind][3+cycle-m_last_bnd[ch]] = 1'b1;
    end
    unique case (req.kind)
      NREQ_START, NREQ_MODE, NREQ_RETUNE: begin
        m_armed[ch]    = 1'b1;
        m_kind[ch]     = req.kind;
        m_cfg[ch]      = req.cfg;
        m_cfg_sent[ch] = 1'b0;
        m_done[ch]     = 1'b0;
        rsp.result     = NRSP_ARMED;
        m_load_missed[ch] = req.kind == NREQ_START && cycle == m_load_cycle[ch];
        if (req.kind == NREQ_START && req.cfg.start_time < ctl.time_now) begin
          cover_count[CV_START_PAST]++;
        end
      end
      NREQ_RELEASE: begin
        if (m_run[ch]) cover_count[CV_RELEASE_RUNNING]++;
        m_run[ch]      = 1'b0;
        m_armed[ch]    = 1'b0;
        m_done[ch]     = 1'b0;
        m_upd_pend[ch] = 1'b0;
        m_owed[ch]     = 0;
        m_gen[ch]++;
        rsp.gen    = m_gen[ch];
        rsp.result = NRSP_RELEASED;
      end
      NREQ_CANCEL: begin
        if (m_armed[ch]) begin
          m_armed[ch] = 1'b0;
          cover_count[CV_CANCEL_WITHDRAWN]++;
        end else if (m_done[ch]) begin
          rsp.result  = NRSP_COMMITTED;
          rsp.time_at = m_done_time[ch];
          cover_count[CV_CANCEL_COMMITTED]++;
          if (m_last_bnd[ch] == cycle || m_start_cyc[ch] == cycle) begin
            cover_count[CV_CANCEL_SAME_CYCLE]++;
          end
        end else begin
          cover_count[CV_CANCEL_NOTHING]++;
        end
      end
      default: ;
    endcase
    return rsp;
  endfunction

  function automatic void model_update(input upd_t u, input int cycle);
    int ch;
    ch = int'(u.chan);
    if (m_last_bnd[ch] == cycle) cover_count[CV_UPDATE_AT_BOUNDARY]++;
    m_upd_pend[ch] = 1'b1;
    m_upd[ch]      = u;
    if (m_owed[ch] > 0) m_owed[ch]--;
  endfunction

  function automatic bit is_long(input int ch);
    return LONG_CODES && (ch == long_channels[0] || ch == long_channels[1]);
  endfunction

  // random settings of a start
  function automatic chan_cfg_t start_cfg(input int ch);
    chan_cfg_t cfg;
    int        n;
    int        pick;
    cfg  = '0;
    pick = int'(rnd(0, 99));
    if (is_long(ch)) cfg.rep.code_len = 10230;
    else if (pick < 25) cfg.rep.code_len = 1;
    else if (pick < 35) cfg.rep.code_len = 2;
    else if (pick < 50) cfg.rep.code_len = 3;
    else if (pick < 70) cfg.rep.code_len = LEN_W'(rnd(4, 13));
    else cfg.rep.code_len = LEN_W'(rnd(14, 60));
    cfg.data_en = chance(30) && !is_long(ch);
    n = cfg.data_en ? (1 << rnd(0, 2)) : int'(rnd(1, 5));
    if (is_long(ch)) n = 1;
    cfg.n_int = NINT_W'(n);
    for (int k = 0; k < NUM_CODES; k++) begin
      if (cfg.data_en && (k == CODE_AI || k == CODE_BI)) begin
        cfg.rep.sec_len[k] = SECLEN_W'(n * int'(rnd(1, 128 / n)));
      end else begin
        cfg.rep.sec_len[k] = chance(10) ? SECLEN_W'(1) : SECLEN_W'(rnd(1, 128));
      end
    end
    cfg.sync_en   = chance(50);
    cfg.sec_valid = chance(50);
    for (int k = 0; k < NUM_CODES; k++) begin
      cfg.sec_phase[k] = SEC_W'(rnd(0, int'(cfg.rep.sec_len[k]) - 1));
    end
    cfg.rep.ratio     = RATIO_W'($urandom);
    cfg.rep.off_fb    = OFF_W'(rnd(8, 128));
    cfg.rep.off_sb    = OFF_W'(rnd(8, 128));
    cfg.rep.off_vel   = OFF_W'(rnd(8, 128));
    cfg.rep.lvl_outer = LVL_W'(rnd(0, 4));
    cfg.rep.lvl_inner = LVL_W'(rnd(0, 4));
    cfg.start_time    = ctl.time_now + TIME_W'(rnd(0, 140));
    if (ctl.time_now > 10) cfg.start_time -= TIME_W'(10);
    cfg.carr_phase = $urandom;
    cfg.carr_freq = $urandom;
    cfg.code_chip = CHIP_W'(rnd(0, int'(cfg.rep.code_len) - 1));
    cfg.code_frac = $urandom;
    cfg.code_rate = is_long(ch) ? RATE_W'(32'hF800_0000 + ($urandom % 32'h07FF_FFFF)) :
        RATE_W'(32'h0800_0000 + ($urandom % 32'hF7FF_FFFF));
    cfg.slew = SLEW_W'($urandom);
    cfg.mode = 2'(rnd(0, 2));
    return cfg;
  endfunction

  function automatic logic signed [SLEW_W-1:0] random_slew();
    int pick;
    pick = int'(rnd(0, 9));
    if (pick == 0) return SLEW_W'(1 << 24);
    if (pick == 1) return -SLEW_W'(1 << 24);
    return SLEW_W'(int'(rnd(0, 1 << 25)) - (1 << 24));
  endfunction

  // settings of a mode change or retune, whose code and secondary lengths the unit must ignore
  function automatic chan_cfg_t commit_cfg(input int ch, input bit retune);
    chan_cfg_t cfg;
    int        n;
    cfg = start_cfg(ch);
    cfg.data_en = m_data_en[ch] && chance(70);
    n = cfg.data_en ? 1 : int'(rnd(1, 5));
    if (cfg.data_en) begin
      for (int p = 2; p >= 0; p--) begin
        if (n == 1 && (m_sec_len[ch][CODE_AI] % (1 << p)) == 0 &&
            (m_sec_len[ch][CODE_BI] % (1 << p)) == 0 && chance(
                60
            )) begin
          n = 1 << p;
        end
      end
    end
    if (is_long(ch)) n = 1;
    cfg.n_int = NINT_W'(n);
    cfg.slew  = retune ? random_slew() : SLEW_W'($urandom);
    return cfg;
  endfunction

  function automatic upd_t make_update(input int ch, input logic [GEN_W-1:0] gen);
    upd_t u;
    u.chan = CHAN_W'(ch);
    u.gen = chance(10) ? gen - GEN_W'(1) : gen;
    u.carr_freq = m_freq[ch] + CARR_W'(int'(rnd(0, 2000)) - 1000);
    u.code_rate = is_long(ch) ? RATE_W'(32'hF800_0000 + ($urandom % 32'h07FF_FFFF)) :
        RATE_W'(32'h0800_0000 + ($urandom % 32'hF7FF_FFFF));
    u.slew = chance(is_long(ch) ? 90 : 35) ? random_slew() : '0;
    u.half_cycle = chance(20);
    u.sync = m_sync[ch] && chance(40);
    for (int k = 0; k < NUM_CODES; k++) u.sec_adj[k] = SEC_W'(rnd(0, m_sec_len[ch][k] - 1));
    return u;
  endfunction

  // TICK CHECK
  function automatic void check_tick(input int ch, input tick_t got, input tick_t exp,
                                     input rep_cfg_t got_cfg, input rep_cfg_t exp_cfg,
                                     input bit check_cfg);
    string where;
    checks++;
    where = $sformatf("cycle %0d channel %0d", cycle, ch);
    if (got.run != exp.run || got.prefill != exp.prefill || got.cfg_load != exp.cfg_load) begin
      fail($sformatf(
           "%s: run/prefill/cfg_load %b%b%b, expected %b%b%b",
           where,
           got.run,
           got.prefill,
           got.cfg_load,
           exp.run,
           exp.prefill,
           exp.cfg_load
           ));
      return;
    end
    if (got.gen != exp.gen) fail($sformatf("%s: gen %0d, expected %0d", where, got.gen, exp.gen));
    if (check_cfg && got_cfg != exp_cfg) fail($sformatf("%s: cfg bus differs", where));
    if (exp.prefill && got.chip != exp.chip) begin
      fail($sformatf("%s: prefill chip %0d, expected %0d", where, got.chip, exp.chip));
    end
    if (!exp.run) return;
    if (got.chip != exp.chip || got.frac != exp.frac) begin
      fail($sformatf(
           "%s: phase %0d+%h, expected %0d+%h", where, got.chip, got.frac, exp.chip, exp.frac));
    end
    if (got.scp != exp.scp) fail($sformatf("%s: scp %h, expected %h", where, got.scp, exp.scp));
    if (got.chip_step != exp.chip_step) begin
      fail($sformatf("%s: chip_step %0d, expected %0d", where, got.chip_step, exp.chip_step));
    end
    if (got.epoch != exp.epoch)
      fail($sformatf("%s: epoch %b, expected %b", where, got.epoch, exp.epoch));
    if (got.sec_idx != exp.sec_idx) begin
      fail($sformatf("%s: sec_idx %h, expected %h", where, got.sec_idx, exp.sec_idx));
    end
    if (got.sec_wipe != exp.sec_wipe) fail($sformatf("%s: sec_wipe", where));
    if (got.carr_idx != exp.carr_idx) begin
      fail($sformatf("%s: carr_idx %0d, expected %0d", where, got.carr_idx, exp.carr_idx));
    end
    if (got.acc != exp.acc || got.istart != exp.istart || got.dump != exp.dump ||
        got.first != exp.first) begin
      fail($sformatf(
           "%s: acc/istart/dump/first %b%b%b%b, expected %b%b%b%b",
           where,
           got.acc,
           got.istart,
           got.dump,
           got.first,
           exp.acc,
           exp.istart,
           exp.dump,
           exp.first
           ));
    end
    if (got.carr_freq != exp.carr_freq || got.code_rate != exp.code_rate) begin
      fail($sformatf(
           "%s: rates %h %h, expected %h %h",
           where,
           got.carr_freq,
           got.code_rate,
           exp.carr_freq,
           exp.code_rate
           ));
    end
  endfunction

  // MAIN LOOP
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($urandom(seed));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      m_run[ch]       = 1'b0;
      m_gen[ch]       = '0;
      m_armed[ch]     = 1'b0;
      m_done[ch]      = 1'b0;
      m_upd_pend[ch]  = 1'b0;
      m_owed[ch]      = 0;
      m_last_bnd[ch]  = -100;
      m_bnd_gap[ch]   = -1;
      m_start_cyc[ch] = -100;
      for (int k = 0; k < 8; k++) last_req_cycle[ch][k] = -100;
    end
    smp.valid           = 1'b0;
    smp.smp             = '0;
    smp.meas            = 1'b0;
    smp.tload           = 1'b0;
    ctl.req_valid       = 1'b0;
    ctl.req             = '0;
    ctl.time_load_value = '0;
    ctl.meas_rd_chan    = '0;
    upd.valid           = 1'b0;
    upd.upd             = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (cycle == 0) process::self().srandom(seed);
      cycle++;
      quiet = cycle > run_cycles - 300;
      observe();
      drive();
      #1;
      sample_handshakes();
      if (cycle == run_cycles) finish_test();
    end
  end

  // OBSERVE THE REGISTERED OUTPUTS OF THIS CYCLE
  task automatic observe();
    // answers, notices and late pulses
    if (ctl.rsp_valid) begin
      got_rsp.push_back(ctl.rsp);
      got_rsp_cycle.push_back(cycle);
    end
    if (ctl.commit_valid) got_commit[ctl.commit.chan].push_back(ctl.commit);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (ctl.late_update[ch]) got_late[ch].push_back(cycle);
    end
    for (int ch = NUM_CHANNELS; ch < MAX_CHANNELS; ch++) begin
      if (ctl.running[ch] || ctl.late_update[ch]) fail("status bit of a channel beyond the build");
    end

    // samples and ticks
    if (slot.slot.valid) begin
      issued_t head;
      if (issued.size() == 0) begin
        fail($sformatf("cycle %0d: slot cycle without an issued sample", cycle));
      end else begin
        // measurement holdoff, decided once per sample
        if (slot.slot.slot == 2'd0) begin
          issued[0].meas = issued[0].meas && meas_gap >= MEAS_HOLDOFF;
          if (issued[0].meas) meas_gap = 1;
          else if (meas_gap < MEAS_HOLDOFF) meas_gap++;
        end
        head = issued[0];
        if (slot.slot.time_at != head.time_at || slot.slot.smp != head.smp) begin
          fail($sformatf(
               "cycle %0d: sample time %0d, expected %0d", cycle, slot.slot.time_at, head.time_at));
        end
        if (cycle != head.pop_cycle + POP_TO_SLOT + int'(slot.slot.slot)) begin
          fail($sformatf("cycle %0d: slot %0d out of step with its pop", cycle, slot.slot.slot));
        end
        for (int e = 0; e < NUM_ENGINES; e++) begin
          tick_t    exp_tick;
          rep_cfg_t exp_cfg;
          bit       check_cfg;
          int       ch;
          ch = SLOTS * e + int'(slot.slot.slot);
          model_sample(ch, head.time_at, head.tload, head.meas, cycle - REQ_TO_TICK, exp_tick,
                       exp_cfg, check_cfg);
          check_tick(ch, slot.tick[e], exp_tick, slot.cfg[e], exp_cfg, check_cfg);
          if (exp_tick.dump && !quiet) schedule_update(ch, m_dump_gen[ch]);
        end
        if (slot.slot.slot == 2'd2) begin
          if (head.meas) begin
            if (meas_done_cycle != cycle - 1 || meas_done_time != head.time_at) begin
              fail($sformatf(
                   "cycle %0d: meas_done in cycle %0d with time %0d, expected %0d",
                   cycle,
                   meas_done_cycle,
                   meas_done_time,
                   head.time_at
                   ));
            end
            meas_read_from = cycle;
          end
          void'(issued.pop_front());
        end
      end
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (slot.tick[e].run || slot.tick[e].prefill || slot.tick[e].cfg_load) begin
          fail($sformatf("cycle %0d: tick outside a slot cycle", cycle));
        end
      end
    end

    // requests and updates of cycle - 4 take effect after this cycle's ticks
    while (req_hist.size() > 0 && req_hist[0].cycle <= cycle - REQ_TO_TICK) begin
      exp_rsp.push_back(model_request(req_hist[0].req, req_hist[0].cycle));
      exp_rsp_cycle.push_back(req_hist[0].cycle);
      void'(req_hist.pop_front());
    end
    while (upd_hist.size() > 0 && upd_hist[0].cycle <= cycle - REQ_TO_TICK) begin
      model_update(upd_hist[0].upd, upd_hist[0].cycle);
      void'(upd_hist.pop_front());
    end

    // running flags show the state three cycles back, which the model has now reached
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (cycle > 8 && m_run[ch] != running_hist[2][ch]) begin
        fail(
            $sformatf(
            "cycle %0d: running[%0d] %b, expected %b", cycle - 3, ch, running_hist[2][ch], m_run[ch]
            ));
      end
    end
    running_hist = {running_hist[1:0], ctl.running};
    compare_queues();

    // measurement
    if (ctl.meas_done) begin
      meas_done_cycle = cycle;
      meas_done_time  = ctl.meas_time;
    end
    if (meas_read_from >= 0 && cycle > meas_read_from && cycle <= meas_read_from + NUM_CHANNELS)
    begin
      int ch;
      ch = cycle - meas_read_from - 1;
      check_latch(ch, ctl.meas_rd_data);
    end
    if (meas_read_from >= 0 && cycle > meas_read_from + NUM_CHANNELS) meas_read_from = -1;
  endtask


  function automatic void check_latch(input int ch, input meas_t got);
    meas_t exp;
    exp = m_latch[ch];
    checks++;
    if (got.running != exp.running || got.gen != exp.gen) begin
      fail($sformatf(
           "cycle %0d: latch of channel %0d running/gen %b/%0d, expected %b/%0d",
           cycle,
           ch,
           got.running,
           got.gen,
           exp.running,
           exp.gen
           ));
    end else if (exp.running && got != exp) begin
      fail($sformatf("cycle %0d: latch of channel %0d differs", cycle, ch));
    end
  endfunction

  function automatic void compare_queues();
    while (exp_rsp.size() > 0 && got_rsp.size() > 0) begin
      nco_rsp_t e;
      nco_rsp_t g;
      e = exp_rsp.pop_front();
      g = got_rsp.pop_front();
      checks++;
      if (got_rsp_cycle[0] - exp_rsp_cycle[0] < 1 ||
          got_rsp_cycle[0] - exp_rsp_cycle[0] > NCO_RSP_BOUND) begin
        fail($sformatf(
             "answer to the request of cycle %0d came in cycle %0d",
             exp_rsp_cycle[0],
             got_rsp_cycle[0]
             ));
      end
      void'(got_rsp_cycle.pop_front());
      void'(exp_rsp_cycle.pop_front());
      if (g.chan != e.chan || g.result != e.result || g.gen != e.gen ||
          (e.result == NRSP_COMMITTED && g.time_at != e.time_at)) begin
        fail($sformatf(
             "answer chan %0d result %0d gen %0d time %0d, expected %0d %0d %0d %0d",
             g.chan,
             g.result,
             g.gen,
             g.time_at,
             e.chan,
             e.result,
             e.gen,
             e.time_at
             ));
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      while (exp_commit[ch].size() > 0 && got_commit[ch].size() > 0) begin
        nco_commit_t e;
        nco_commit_t g;
        e = exp_commit[ch].pop_front();
        g = got_commit[ch].pop_front();
        checks++;
        if (g != e) begin
          fail($sformatf(
               "commit of channel %0d gen %0d failed %b time %0d, expected %0d %b %0d",
               ch,
               g.gen,
               g.failed,
               g.time_at,
               e.gen,
               e.failed,
               e.time_at
               ));
        end
      end
      while (exp_late[ch].size() > 0 && got_late[ch].size() > 0) begin
        int e;
        int g;
        e = exp_late[ch].pop_front();
        g = got_late[ch].pop_front();
        checks++;
        if (e != g)
          fail($sformatf("late pulse of channel %0d in cycle %0d, expected %0d", ch, g, e));
      end
      if (got_late[ch].size() > 0 && got_late[ch][0] < cycle - 8) begin
        fail($sformatf("unexpected late pulse of channel %0d in cycle %0d", ch, got_late[ch][0]));
        void'(got_late[ch].pop_front());
      end
      if (got_commit[ch].size() > 2) fail($sformatf("unexpected commits of channel %0d", ch));
      if (exp_commit[ch].size() > 2) fail($sformatf("missing commits of channel %0d", ch));
    end
  endfunction

  // the loop processor answers every dump, mostly in time
  function automatic void schedule_update(input int ch, input logic [GEN_W-1:0] gen);
    upd_rec_t rec;
    int       gap;
    int       pick;
    gap  = (m_bnd_gap[ch] > 0) ? m_bnd_gap[ch] : 40;
    pick = int'(rnd(0, 99));
    if (pick < 70) rec.cycle = cycle + int'(rnd(0, gap / 2 + 1));
    else if (pick < 85) rec.cycle = cycle + gap - REQ_TO_TICK + int'(rnd(0, 2)) - 1;
    else rec.cycle = cycle + gap + int'(rnd(1, gap));
    rec.upd = make_update(ch, gen);
    upd_sched.push_back(rec);
  endfunction

  // DRIVE THE INPUTS OF THIS CYCLE
  task automatic drive();
    int pick;

    // samples
    if (cycle % 4000 == 0) density = int'(rnd(5, 100));
    if (fifo.size() < 4 && chance(density) && !quiet) begin
      sample_t s;
      s.smp   = smp_t'($urandom);
      s.meas  = 1'b0;
      s.tload = 1'b0;
      if (--samples_to_meas <= 0) begin
        s.meas          = 1'b1;
        samples_to_meas = int'(rnd(60, 1600));
      end
      if (--samples_to_tload <= 0 && !fifo_has_tload()) begin
        s.tload          = 1'b1;
        samples_to_tload = int'(rnd(2000, 6000));
        tload_value      = {$urandom, $urandom} >> rnd(0, 40);
      end
      fifo.push_back(s);
    end
    smp.valid = fifo.size() > 0;
    if (fifo.size() > 0) begin
      smp.smp   = fifo[0].smp;
      smp.meas  = fifo[0].meas;
      smp.tload = fifo[0].tload;
    end else begin
      smp.meas  = 1'b0;
      smp.tload = 1'b0;
    end
    ctl.time_load_value = tload_value;

    // requests
    ctl.req_valid = 1'b0;
    if (chance(12)) begin
      nco_req_t req;
      int       ch;
      ch       = int'(rnd(0, NUM_CHANNELS - 1));
      req      = '0;
      req.chan = CHAN_W'(ch);
      pick     = int'(rnd(0, 99));
      if (!m_run[ch] && !m_armed[ch]) begin
        req.kind = pick < 85 ? NREQ_START : (pick < 93 ? NREQ_CANCEL : NREQ_RELEASE);
      end else if (!m_run[ch]) begin
        req.kind = pick < 8 ? NREQ_START : (pick < 50 ? NREQ_CANCEL :
                   (pick < 60 ? NREQ_RELEASE : 3'd0));
      end else if (!m_armed[ch]) begin
        req.kind = pick < 20 ? NREQ_RETUNE : (pick < 40 ? NREQ_MODE : (pick < 70 ? NREQ_CANCEL :
                   (pick < 70 + (is_long(ch) ? 0 : 12) ? NREQ_RELEASE : 3'd0)));
      end else begin
        req.kind = pick < 50 ? NREQ_CANCEL : (pick < 53 && !is_long(ch) ? NREQ_RELEASE : 3'd0);
      end
      if (req.kind == NREQ_START) req.cfg = start_cfg(ch);
      else if (req.kind == NREQ_RETUNE) req.cfg = commit_cfg(ch, 1'b1);
      else if (req.kind == NREQ_MODE) req.cfg = commit_cfg(ch, 1'b0);
      if (req.kind != 3'd0) begin
        ctl.req_valid = 1'b1;
        ctl.req       = req;
      end
    end

    // loop updates, one per cycle in the order they fall due
    upd.valid = 1'b0;
    upd_sched.sort with (item.cycle);
    if (upd_sched.size() > 0 && upd_sched[0].cycle <= cycle) begin
      upd.valid = 1'b1;
      upd.upd   = upd_sched[0].upd;
      void'(upd_sched.pop_front());
    end

    // measurement read-back after each measurement sample
    if (meas_read_from >= 0 && cycle >= meas_read_from && cycle < meas_read_from + NUM_CHANNELS)
    begin
      ctl.meas_rd_chan = CHAN_W'(cycle - meas_read_from);
    end
    if (quiet) begin
      ctl.req_valid = 1'b0;
      upd.valid     = 1'b0;
    end
  endtask

  function automatic bit fifo_has_tload();
    foreach (fifo[i]) if (fifo[i].tload) return 1'b1;
    return 1'b0;
  endfunction

  // HANDSHAKES TAKEN AT THE NEXT EDGE
  task automatic sample_handshakes();
    if (smp.valid && smp.ready) begin
      issued_t s;
      if (fifo.size() == 0) begin
        fail($sformatf("cycle %0d: pop of an empty intake", cycle));
      end else begin
        s.smp        = fifo[0].smp;
        s.meas       = fifo[0].meas;
        s.tload      = fifo[0].tload;
        s.time_at    = fifo[0].tload ? tload_value : time_counter;
        s.pop_cycle  = cycle;
        time_counter = s.time_at + 1;
        issued.push_back(s);
        void'(fifo.pop_front());
      end
    end
    if (ctl.time_now != time_counter && !(smp.valid && smp.ready)) begin
      fail($sformatf("cycle %0d: time_now %0d, expected %0d", cycle, ctl.time_now, time_counter));
    end
    if (ctl.req_valid && ctl.req_ready) req_hist.push_back('{cycle: cycle, req: ctl.req});
    if (upd.valid) upd_hist.push_back('{cycle: cycle, upd: upd.upd});
  endtask

  // END OF TEST
  task automatic finish_test();
    string names[CV_NUM];
    int    missing;
    names = '{
        "cancel meets commit",
        "cancel answers committed",
        "cancel withdraws",
        "cancel with nothing pending",
        "commit beats update",
        "stale update dropped",
        "late update",
        "update at the boundary",
        "time load fails a start",
        "measurement on an epoch",
        "measurement on a boundary",
        "forward slew L=10230",
        "backward slew L=10230",
        "forward slew L=1",
        "backward slew L=1",
        "backward slew across the wrap",
        "secondary sync",
        "N switch",
        "start in the past",
        "retune commit",
        "mode commit",
        "release while running",
        "half cycle",
        "double chip step",
        "epoch withdrawn by a backward slew"
    };
    missing = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (exp_commit[ch].size() != 0 || got_commit[ch].size() != 0 || exp_late[ch].size() != 0 ||
          got_late[ch].size() != 0) begin
        fail($sformatf("channel %0d: unmatched commits or late pulses at the end", ch));
      end
    end
    if (exp_rsp.size() != 0 || got_rsp.size() != 0) fail("unmatched answers at the end");
    $display("checks %0d, errors %0d", checks, errors);
    for (int i = 0; i < CV_NUM; i++) begin
      $display("  %s: %0d", names[i], cover_count[i]);
      if (cover_count[i] == 0 && (LONG_CODES || !(i inside {CV_SLEW_FWD_LONG, CV_SLEW_BACK_LONG})))
        missing++;
    end
    $display("  requests within 3 cycles of a boundary (kind: offsets -3..3)");
    for (int kind = NREQ_MODE; kind <= NREQ_CANCEL; kind++) begin
      $display("    %0d: %b%b%b%b%b%b%b", kind, near_boundary[kind][0], near_boundary[kind][1],
               near_boundary[kind][2], near_boundary[kind][3], near_boundary[kind][4],
               near_boundary[kind][5], near_boundary[kind][6]);
      for (int offset = 0; offset < 7; offset++) if (!near_boundary[kind][offset]) missing++;
    end
    if (checks < 100000) fail("too few checks");
    if (missing != 0) fail($sformatf("%0d coverage items not reached", missing));
    if (errors == 0) $display("PASS tb_nco seed %0d", seed);
    else $display("FAIL tb_nco seed %0d: %0d errors", seed, errors);
    if (errors != 0) $fatal(1, "tb_nco failed");
    $finish;
  endtask

endmodule
