// Chip windows and tap replicas of one engine's three channels.
module lao_rep_engine
  import lao_pkg::*;
#(
    parameter  bit          DATA_TAPS_EN = 1'b1,
    parameter  bit          VEVL_TAPS_EN = 1'b1,
    localparam int unsigned WORD_W       = 256,
    localparam int unsigned WADDR_W      = 8,
    localparam int unsigned LANE_W       = 64,
    localparam int unsigned SEC_CHIPS    = 128
) (
    input logic clk,
    input logic rst_n,
    input logic slot_valid,
    input logic [SLOT_W-1:0] slot,
    input tick_t tick,
    input rep_cfg_t cfg,
    input logic [SLOTS-1:0][NUM_CODES-1:0][SEC_CHIPS-1:0] sec_code,
    output logic [SLOTS-1:0] ram_claim,  // tracking owns the RAM this cycle
    output logic [SLOTS-1:0] ram_rd,
    output logic [WADDR_W-1:0] ram_addr,
    input logic [SLOTS-1:0][WORD_W-1:0] ram_rdata,
    input logic [SLOTS-1:0] flush,  // the loader wrote the channel's RAM
    output rep_t [NUM_TAPS_MAX-1:0] replica,
    output logic window_miss
);

  localparam logic [NUM_TAPS_MAX-1:0] TAP_MASK = tap_mask(VEVL_TAPS_EN, DATA_TAPS_EN);
  localparam int unsigned ENTRIES = 2;
  // Chips 0 to 7 of every code are kept apart from the two word entries. When the last word of a
  // code holds one or two chips, three words are live near the wrap, and the head covers the third.
  localparam int unsigned HEAD_CHIPS = 8;
  localparam int unsigned NUM_POS = 3;  // tap chips i - 1, i and i + 1
  localparam int unsigned NUM_AHEAD = 6;  // chips i - 2 to i + 3 for the next visit
  localparam int unsigned NUM_CLS = 7;
  localparam int unsigned STEP_W = 20;  // subcarrier offset term, bits 27:8 of the phase

  // nearest chips first: i, i + 1, i - 1, i + 2, i + 3, i - 2
  localparam int unsigned FETCH_ORDER[NUM_AHEAD] = '{2, 3, 1, 4, 5, 0};

  // Tap offset classes, each a distinct offset.
  localparam int unsigned CLS_P = 0;
  localparam int unsigned CLS_FB_E = 1;
  localparam int unsigned CLS_FB_L = 2;
  localparam int unsigned CLS_SB_E = 3;
  localparam int unsigned CLS_SB_L = 4;
  localparam int unsigned CLS_VEL_E = 5;
  localparam int unsigned CLS_VEL_L = 6;

  function automatic int unsigned tap_class(input logic [TAP_W-1:0] tap);
    case (tap)
      TAP_FB_VE:        return CLS_VEL_E;
      TAP_FB_E:         return CLS_FB_E;
      TAP_FB_L:         return CLS_FB_L;
      TAP_FB_VL:        return CLS_VEL_L;
      TAP_A_E, TAP_B_E: return CLS_SB_E;
      TAP_A_L, TAP_B_L: return CLS_SB_L;
      default:          return CLS_P;
    endcase
  endfunction

  typedef logic [NUM_CODES-1:0] chips_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SCIDX_W-1:0] sc_index(input logic [STEP_W-1:0] phase);
    return phase[STEP_W-1-:SCIDX_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Replica of one tap from its four chip bits and subcarrier index.
  function automatic rep_t make_replica(input logic [TAP_W-1:0] tap, input chips_t chip,
                                        input logic [SCIDX_W-1:0] k, input logic [LVL_W-1:0] outer,
                                        input logic [LVL_W-1:0] inner);
    logic signed [REP_W-1:0] a;
    logic signed [REP_W-1:0] b;
    logic signed [REP_W-1:0] re;
    logic signed [REP_W-1:0] im;
    logic                    flip;
    rep_t                    result;

    // subcarrier
    a = (k[1] == k[0]) ? REP_W'(outer) : REP_W'(inner);
    b = (k[1] == k[0]) ? REP_W'(inner) : REP_W'(outer);
    if (k[2] ^ k[1]) a = -a;
    if (k[2]) b = -b;

    case (tap)
      TAP_FB_VE, TAP_FB_E, TAP_FB_P, TAP_FB_L, TAP_FB_VL: begin
        if (chip[CODE_AQ] == chip[CODE_BQ]) begin
          re = '0;
          im = a <<< 1;
        end else begin
          re = b <<< 1;
          im = '0;
        end
        flip = chip[CODE_AQ];
      end
      TAP_A_E, TAP_A_P, TAP_A_L: begin
        re   = b;
        im   = a;
        flip = chip[CODE_AQ];
      end
      TAP_B_E, TAP_B_P, TAP_B_L: begin
        re   = -b;
        im   = a;
        flip = chip[CODE_BQ];
      end
      TAP_AD_P: begin
        re   = a;
        im   = -b;
        flip = chip[CODE_AI];
      end
      default: begin
        re   = a;
        im   = b;
        flip = chip[CODE_BI];
      end
    endcase

    result.re = flip ? -re : re;
    result.im = flip ? -im : im;
    return result;
  endfunction

  // CHANNEL STATE
  rep_cfg_t [    SLOTS-1:0]                                cfg_q;
  logic     [    SLOTS-1:0][          2:0][    STEP_W-1:0] sc_step_q;  // fb, sb, vel
  logic     [    SLOTS-1:0]                                head_valid_q;
  logic     [    SLOTS-1:0][NUM_CODES-1:0][HEAD_CHIPS-1:0] head_q;
  logic     [    SLOTS-1:0][  ENTRIES-1:0]                 entry_valid_q;
  logic     [    SLOTS-1:0][  ENTRIES-1:0][   WADDR_W-1:0] entry_tag_q;
  logic     [    SLOTS-1:0][  ENTRIES-1:0][    WORD_W-1:0] entry_data_q;

  // STAGE 1 REGISTERS
  logic                                                    s1_valid;
  logic                                                    s1_run;
  logic                                                    s1_active;
  logic                                                    s1_cfg_load;
  logic     [   SLOT_W-1:0]                                s1_slot;
  logic     [   CHIP_W-1:0]                                s1_chip;
  logic     [          7:0]                                s1_frac;
  logic     [   STEP_W-1:0]                                s1_phase;
  logic     [NUM_CODES-1:0][    SEC_W-1:0]                 s1_sec_idx;
  logic                                                    s1_sec_wipe;
  logic     [    SLOTS-1:0]                                s1_claim;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid    <= 1'b0;
      s1_run      <= 1'b0;
      s1_active   <= 1'b0;
      s1_cfg_load <= 1'b0;
      s1_slot     <= '0;
      s1_claim    <= '0;
      ram_claim   <= '0;
    end else begin
      s1_valid    <= slot_valid && slot < SLOT_W'(SLOTS);
      s1_run      <= slot_valid && tick.run;
      s1_active   <= slot_valid && (tick.run || tick.prefill);
      s1_cfg_load <= slot_valid && tick.cfg_load;
      s1_slot     <= slot;
      for (int j = 0; j < SLOTS; j++) begin
        s1_claim[j] <= slot_valid && (tick.run || tick.prefill) && slot == SLOT_W'(j);
      end
      ram_claim <= s1_claim;
    end
  end

  always_ff @(posedge clk) begin
    s1_chip     <= tick.chip;
    s1_frac     <= tick.frac[FRAC_W-1-:8];
    s1_phase    <= tick.scp[SCP_W-1-:STEP_W];
    s1_sec_idx  <= tick.sec_idx;
    s1_sec_wipe <= tick.sec_wipe;
  end

  // The engine takes the phase fields of the tick, the rest is for the correlator.
  logic unused_tick;
  assign unused_tick = ^tick;

  // CONFIGURATION
  always_ff @(posedge clk) begin
    for (int j = 0; j < SLOTS; j++) begin
      if (slot_valid && tick.cfg_load && slot == SLOT_W'(j)) begin
        cfg_q[j] <= cfg;
      end
    end
  end

  // STAGE 1: TAP CHIPS
  logic     [   SLOT_W-1:0]                           ch;
  rep_cfg_t                                           ccfg;
  logic     [   CHIP_W-1:0]                           last_chip;
  logic     [    LEN_W-1:0]                           code_len;
  logic                                               wrap_back;
  logic                                               wrap_fwd;
  logic     [  NUM_POS-1:0][   CHIP_W-1:0]            pos_chip;
  logic     [NUM_AHEAD-1:0][   CHIP_W-1:0]            ahead_chip;
  logic     [NUM_AHEAD-1:0]                           ahead_need;
  logic     [  NUM_POS-1:0]                           pos_head;
  logic     [  NUM_POS-1:0][NUM_CODES-1:0][SEC_W-1:0] pos_sec;
  logic     [  NUM_CLS-1:0][          1:0]            cls_pos;
  logic     [      OFF_W:0]                           sum_fb;
  logic     [      OFF_W:0]                           sum_sb;
  logic     [      OFF_W:0]                           sum_vel;

  // Slot numbers are compared with each of the three channels rather than used as an index, so
  // the unused code 3 selects none.
  always_comb begin
    ccfg = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (s1_slot == SLOT_W'(j)) ccfg = cfg_q[j];
    end
  end

  assign ch          = s1_slot;
  assign code_len    = ccfg.code_len;
  assign last_chip   = CHIP_W'(code_len - 1'b1);
  assign wrap_back   = s1_chip == '0;
  assign wrap_fwd    = s1_chip == last_chip;

  assign pos_chip[0] = wrap_back ? last_chip : s1_chip - 1'b1;
  assign pos_chip[1] = s1_chip;
  assign pos_chip[2] = wrap_fwd ? '0 : s1_chip + 1'b1;

  // Chips of the next visit with one wrap. Codes of up to eight chips sit in the head and use no
  // entry, so the single wrap is exact wherever an entry is used.
  always_comb begin
    logic [LEN_W-1:0] fwd2;
    logic [LEN_W-1:0] fwd3;
    fwd2 = LEN_W'(s1_chip) + LEN_W'(2);
    fwd3 = LEN_W'(s1_chip) + LEN_W'(3);
    ahead_chip[0] = s1_chip - CHIP_W'(2);
    if (s1_chip < CHIP_W'(2)) ahead_chip[0] = ahead_chip[0] + CHIP_W'(code_len);
    ahead_chip[1] = pos_chip[0];
    ahead_chip[2] = pos_chip[1];
    ahead_chip[3] = pos_chip[2];
    ahead_chip[4] = CHIP_W'((fwd2 >= code_len) ? fwd2 - code_len : fwd2);
    ahead_chip[5] = CHIP_W'((fwd3 >= code_len) ? fwd3 - code_len : fwd3);
  end

  always_comb begin
    for (int m = 0; m < NUM_AHEAD; m++) begin
      ahead_need[m] = s1_active && code_len > LEN_W'(HEAD_CHIPS) &&
                      ahead_chip[m] >= CHIP_W'(HEAD_CHIPS);
    end
    for (int p = 0; p < NUM_POS; p++) begin
      pos_head[p] = pos_chip[p] < CHIP_W'(HEAD_CHIPS);
    end
  end

  // WINDOW STAGE REGISTERS
  // The window lookup and the fetch decision take a stage of their own. The channel's next
  // visit reads the window state three cycles later, after stage 2 has written it.
  logic                                           w_valid;
  logic                                           w_run;
  logic                                           w_active;
  logic [   SLOT_W-1:0]                           w_ch;
  logic [  NUM_POS-1:0][   CHIP_W-1:0]            w_pos_chip;
  logic [NUM_AHEAD-1:0][   CHIP_W-1:0]            w_ahead_chip;
  logic [NUM_AHEAD-1:0]                           w_ahead_need;
  logic [  NUM_POS-1:0]                           w_pos_head;
  logic [  NUM_POS-1:0][NUM_CODES-1:0][SEC_W-1:0] w_pos_sec;
  logic [  NUM_CLS-1:0][          1:0]            w_cls_pos;
  logic                                           w_sec_wipe;
  logic [   STEP_W-1:0]                           w_phase;
  logic [    LVL_W-1:0]                           w_outer;
  logic [    LVL_W-1:0]                           w_inner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid  <= 1'b0;
      w_run    <= 1'b0;
      w_active <= 1'b0;
    end else begin
      w_valid  <= s1_valid;
      w_run    <= s1_run;
      w_active <= s1_active;
    end
  end

  always_ff @(posedge clk) begin
    w_ch         <= ch;
    w_pos_chip   <= pos_chip;
    w_ahead_chip <= ahead_chip;
    w_ahead_need <= ahead_need;
    w_pos_head   <= pos_head;
    w_pos_sec    <= pos_sec;
    w_cls_pos    <= cls_pos;
    w_sec_wipe   <= s1_sec_wipe;
    w_phase      <= s1_phase;
    w_outer      <= ccfg.lvl_outer;
    w_inner      <= ccfg.lvl_inner;
  end

  // WINDOW STAGE: LOOKUP AND FETCH
  logic [NUM_AHEAD-1:0][ENTRIES-1:0] ahead_hit;
  logic [  ENTRIES-1:0]              entry_keep;
  logic                              fetch;
  logic                              fetch_head;
  logic [  WADDR_W-1:0]              fetch_word;
  logic [  ENTRIES-1:0]              fill_entry;
  logic [  ENTRIES-1:0]              eff_valid;
  logic [  ENTRIES-1:0][WADDR_W-1:0] eff_tag;
  logic [  NUM_POS-1:0]              pos_entry;
  logic [  NUM_POS-1:0]              pos_found;
  logic                              cur_head_valid;
  logic [  ENTRIES-1:0]              cur_entry_valid;
  logic [  ENTRIES-1:0][WADDR_W-1:0] cur_entry_tag;

  always_comb begin
    cur_head_valid  = 1'b0;
    cur_entry_valid = '0;
    cur_entry_tag   = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (w_ch == SLOT_W'(j)) begin
        cur_head_valid  = head_valid_q[j];
        cur_entry_valid = entry_valid_q[j];
        cur_entry_tag   = entry_tag_q[j];
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NUM_AHEAD; m++) begin
      for (int n = 0; n < ENTRIES; n++) begin
        ahead_hit[m][n] = cur_entry_valid[n] && cur_entry_tag[n] == w_ahead_chip[m][CHIP_W-1:6];
      end
    end
  end

  // Fetch the nearest missing word into an entry that the next visit does not need, else
  // refill the head. One read per visit is enough because the window gains at most one
  // word per sample outside the head.
  always_comb begin
    fetch      = 1'b0;
    fetch_head = 1'b0;
    fetch_word = '0;
    fill_entry = '0;
    entry_keep = '0;
    for (int m = 0; m < NUM_AHEAD; m++) begin
      entry_keep |= w_ahead_need[m] ? ahead_hit[m] : '0;
    end
    for (int r = 0; r < NUM_AHEAD; r++) begin
      if (!fetch && w_ahead_need[FETCH_ORDER[r]] && ahead_hit[FETCH_ORDER[r]] == '0) begin
        fetch      = 1'b1;
        fetch_word = w_ahead_chip[FETCH_ORDER[r]][CHIP_W-1:6];
      end
    end
    if (fetch) begin
      if (!entry_keep[0]) begin
        fill_entry[0] = 1'b1;
      end else if (!entry_keep[1]) begin
        fill_entry[1] = 1'b1;
      end else begin
        fetch = 1'b0;
      end
    end
    if (!fetch && w_active && !cur_head_valid) begin
      fetch      = 1'b1;
      fetch_head = 1'b1;
      fetch_word = '0;
    end
  end

  always_comb begin
    ram_rd   = '0;
    ram_addr = fetch_word;
    for (int j = 0; j < SLOTS; j++) begin
      ram_rd[j] = fetch && w_ch == SLOT_W'(j);
    end
  end

  // lookup with the word fetched now, which stage 2 takes straight from the RAM
  always_comb begin
    for (int n = 0; n < ENTRIES; n++) begin
      eff_valid[n] = fill_entry[n] || cur_entry_valid[n];
      eff_tag[n]   = fill_entry[n] ? fetch_word : cur_entry_tag[n];
    end
    for (int p = 0; p < NUM_POS; p++) begin
      logic [1:0] hit;
      for (int n = 0; n < ENTRIES; n++) begin
        hit[n] = eff_valid[n] && eff_tag[n] == w_pos_chip[p][CHIP_W-1:6];
      end
      pos_entry[p] = !hit[0];
      pos_found[p] = w_pos_head[p] ? (cur_head_valid || fetch_head) : |hit;
    end
  end

  // secondary index of each tap chip, one period back or ahead at the wrap
  always_comb begin
    for (int k = 0; k < NUM_CODES; k++) begin
      logic [SEC_W-1:0] len_m1;
      len_m1 = SEC_W'(ccfg.sec_len[k] - 1'b1);
      pos_sec[1][k] = s1_sec_idx[k];
      pos_sec[0][k] = !wrap_back ? s1_sec_idx[k] : (s1_sec_idx[k] == '0) ? len_m1 :
                      s1_sec_idx[k] - 1'b1;
      pos_sec[2][k] = !wrap_fwd ? s1_sec_idx[k] : (s1_sec_idx[k] == len_m1) ? '0 :
                      s1_sec_idx[k] + 1'b1;
    end
  end

  // tap chip of each offset class, 0 for i - 1, 1 for i and 2 for i + 1
  assign sum_fb  = {1'b0, s1_frac} + {1'b0, ccfg.off_fb};
  assign sum_sb  = {1'b0, s1_frac} + {1'b0, ccfg.off_sb};
  assign sum_vel = {1'b0, s1_frac} + {1'b0, ccfg.off_vel};

  always_comb begin
    cls_pos[CLS_P]     = 2'd1;
    cls_pos[CLS_FB_E]  = sum_fb[OFF_W] ? 2'd2 : 2'd1;
    cls_pos[CLS_SB_E]  = sum_sb[OFF_W] ? 2'd2 : 2'd1;
    cls_pos[CLS_VEL_E] = sum_vel[OFF_W] ? 2'd2 : 2'd1;
    cls_pos[CLS_FB_L]  = (s1_frac < ccfg.off_fb) ? 2'd0 : 2'd1;
    cls_pos[CLS_SB_L]  = (s1_frac < ccfg.off_sb) ? 2'd0 : 2'd1;
    cls_pos[CLS_VEL_L] = (s1_frac < ccfg.off_vel) ? 2'd0 : 2'd1;
  end

  // Subcarrier offset terms, written only on a configuration load.
  always_ff @(posedge clk) begin
    if (s1_cfg_load) begin
      sc_step_q[ch][0] <= STEP_W'(ccfg.off_fb) * STEP_W'(ccfg.ratio);
      sc_step_q[ch][1] <= STEP_W'(ccfg.off_sb) * STEP_W'(ccfg.ratio);
      sc_step_q[ch][2] <= STEP_W'(ccfg.off_vel) * STEP_W'(ccfg.ratio);
    end
  end

  // STAGE 2 REGISTERS
  logic                                         s2_valid;
  logic                                         s2_run;
  logic [ SLOT_W-1:0]                           s2_ch;
  logic                                         s2_fetch_head;
  logic [ENTRIES-1:0]                           s2_fill_entry;
  logic [WADDR_W-1:0]                           s2_fetch_word;
  logic [NUM_POS-1:0][          5:0]            s2_pos_bit;
  logic [NUM_POS-1:0]                           s2_pos_head;
  logic [NUM_POS-1:0]                           s2_pos_entry;
  logic [NUM_POS-1:0]                           s2_pos_found;
  logic [NUM_POS-1:0][NUM_CODES-1:0][SEC_W-1:0] s2_pos_sec;
  logic                                         s2_sec_wipe;
  logic [NUM_CLS-1:0][          1:0]            s2_cls_pos;
  logic [ STEP_W-1:0]                           s2_phase;
  logic [  LVL_W-1:0]                           s2_outer;
  logic [  LVL_W-1:0]                           s2_inner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid      <= 1'b0;
      s2_run        <= 1'b0;
      s2_fetch_head <= 1'b0;
      s2_fill_entry <= '0;
    end else begin
      s2_valid      <= w_valid;
      s2_run        <= w_run;
      s2_fetch_head <= fetch_head;
      s2_fill_entry <= fill_entry;
    end
  end

  always_ff @(posedge clk) begin
    s2_ch         <= w_ch;
    s2_fetch_word <= fetch_word;
    s2_pos_head   <= w_pos_head;
    s2_pos_entry  <= pos_entry;
    s2_pos_found  <= pos_found;
    s2_pos_sec    <= w_pos_sec;
    s2_sec_wipe   <= w_sec_wipe;
    s2_cls_pos    <= w_cls_pos;
    s2_phase      <= w_phase;
    s2_outer      <= w_outer;
    s2_inner      <= w_inner;
    for (int p = 0; p < NUM_POS; p++) begin
      s2_pos_bit[p] <= w_pos_chip[p][5:0];
    end
  end

  // STAGE 2: CHIP LOOKUP AND SUBCARRIER INDICES
  logic [   WORD_W-1:0]                 rdata;
  logic [  ENTRIES-1:0][    WORD_W-1:0] entry_word;
  logic [NUM_CODES-1:0][HEAD_CHIPS-1:0] head_word;
  logic [  NUM_POS-1:0][ NUM_CODES-1:0] pos_chips;
  logic [  NUM_CLS-1:0][   SCIDX_W-1:0] cls_sc;
  logic [          2:0][    STEP_W-1:0] step;
  logic [  ENTRIES-1:0][    WORD_W-1:0] cur_data;
  logic [NUM_CODES-1:0][HEAD_CHIPS-1:0] cur_head;
  logic [NUM_CODES-1:0][ SEC_CHIPS-1:0] cur_sec;

  always_comb begin
    rdata    = '0;
    cur_data = '0;
    cur_head = '0;
    cur_sec  = '0;
    step     = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (s2_ch == SLOT_W'(j)) begin
        rdata    = ram_rdata[j];
        cur_data = entry_data_q[j];
        cur_head = head_q[j];
        cur_sec  = sec_code[j];
        step     = sc_step_q[j];
      end
    end
  end

  always_comb begin
    for (int n = 0; n < ENTRIES; n++) begin
      entry_word[n] = s2_fill_entry[n] ? rdata : cur_data[n];
    end
    for (int k = 0; k < NUM_CODES; k++) begin
      head_word[k] = s2_fetch_head ? rdata[LANE_W*k+:HEAD_CHIPS] : cur_head[k];
    end
    for (int p = 0; p < NUM_POS; p++) begin
      for (int k = 0; k < NUM_CODES; k++) begin
        logic prim;
        logic sec;
        logic [LANE_W-1:0] lane;
        lane = entry_word[s2_pos_entry[p]][LANE_W*k+:LANE_W];
        prim = s2_pos_head[p] ? head_word[k][s2_pos_bit[p][2:0]] : lane[s2_pos_bit[p]];
        sec = cur_sec[k][s2_pos_sec[p][k]];
        pos_chips[p][k] = prim ^ (s2_sec_wipe && sec);
      end
    end
  end

  assign window_miss = s2_run && s2_pos_found != '1;

  always_comb begin
    cls_sc[CLS_P]     = sc_index(s2_phase);
    cls_sc[CLS_FB_E]  = sc_index(s2_phase + step[0]);
    cls_sc[CLS_FB_L]  = sc_index(s2_phase - step[0]);
    cls_sc[CLS_SB_E]  = sc_index(s2_phase + step[1]);
    cls_sc[CLS_SB_L]  = sc_index(s2_phase - step[1]);
    cls_sc[CLS_VEL_E] = sc_index(s2_phase + step[2]);
    cls_sc[CLS_VEL_L] = sc_index(s2_phase - step[2]);
  end

  // WINDOW STATE
  // A loader write wins over a fill in the same cycle, because the fill may hold the word as it
  // was before the write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q  <= '0;
      entry_valid_q <= '0;
    end else begin
      for (int j = 0; j < SLOTS; j++) begin
        if (flush[j]) begin
          head_valid_q[j]  <= 1'b0;
          entry_valid_q[j] <= '0;
        end else if (s2_valid && s2_ch == 2'(j)) begin
          if (s2_fetch_head) head_valid_q[j] <= 1'b1;
          entry_valid_q[j] <= entry_valid_q[j] | s2_fill_entry;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < SLOTS; j++) begin
      if (s2_valid && s2_ch == 2'(j)) begin
        if (s2_fetch_head) head_q[j] <= head_word;
        for (int n = 0; n < ENTRIES; n++) begin
          if (s2_fill_entry[n]) begin
            entry_tag_q[j][n]  <= s2_fetch_word;
            entry_data_q[j][n] <= rdata;
          end
        end
      end
    end
  end

  // STAGE 3 REGISTERS
  logic                              s3_run;
  logic [NUM_POS-1:0][NUM_CODES-1:0] s3_pos_chips;
  logic [NUM_CLS-1:0][          1:0] s3_cls_pos;
  logic [NUM_CLS-1:0][  SCIDX_W-1:0] s3_cls_sc;
  logic [  LVL_W-1:0]                s3_outer;
  logic [  LVL_W-1:0]                s3_inner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_run <= 1'b0;
    end else begin
      s3_run <= s2_run;
    end
  end

  always_ff @(posedge clk) begin
    s3_pos_chips <= pos_chips;
    s3_cls_pos   <= s2_cls_pos;
    s3_cls_sc    <= cls_sc;
    s3_outer     <= s2_outer;
    s3_inner     <= s2_inner;
  end

  // STAGE 3: REPLICAS
  // The tap chip position is 0 to 2, so position 3 picks chip i + 1 rather than reading past the
  // three positions.
  function automatic chips_t pick_chips(input logic [NUM_POS-1:0][NUM_CODES-1:0] chips,
                                        input logic [1:0] pos);
    if (pos[1]) return chips[2];
    return pos[0] ? chips[1] : chips[0];
  endfunction

  for (genvar tap = 0; tap < NUM_TAPS_MAX; tap++) begin : g_tap
    if (TAP_MASK[tap]) begin : g_present
      localparam int unsigned CLS = tap_class(TAP_W'(tap));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          replica[tap] <= '0;
        end else if (s3_run) begin
          replica[tap] <= make_replica(
              TAP_W'(tap),
              pick_chips(
                  s3_pos_chips, s3_cls_pos[CLS]
              ),
              s3_cls_sc[CLS],
              s3_outer,
              s3_inner
          );
        end else begin
          replica[tap] <= '0;
        end
      end
    end else begin : g_absent
      // The correlator builds no accumulator for this tap.
      assign replica[tap] = '0;
    end
  end

endmodule
