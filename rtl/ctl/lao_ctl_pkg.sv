// Internal types of the control unit.
package lao_ctl_pkg;
  import lao_pkg::*;

  // REGISTER MAP
  localparam int unsigned WORD_W = 6;
  localparam int unsigned RW_WORDS = 30;  // CODE_LEN to ST_ACQ_TEST

  localparam logic [WORD_W-1:0] W_CODE_LEN = 6'd0;
  localparam logic [WORD_W-1:0] W_SEC_LEN = 6'd1;
  localparam logic [WORD_W-1:0] W_SC_RATIO = 6'd2;
  localparam logic [WORD_W-1:0] W_SC_LEVEL = 6'd3;
  localparam logic [WORD_W-1:0] W_SPACING = 6'd4;
  localparam logic [WORD_W-1:0] W_INTEG = 6'd5;
  localparam logic [WORD_W-1:0] W_LOOP0 = 6'd6;
  localparam logic [WORD_W-1:0] W_REC_EN = 6'd14;
  localparam logic [WORD_W-1:0] W_PULL_IN = 6'd15;
  localparam logic [WORD_W-1:0] W_START_LO = 6'd16;
  localparam logic [WORD_W-1:0] W_START_HI = 6'd17;
  localparam logic [WORD_W-1:0] W_CARR_FREQ = 6'd18;
  localparam logic [WORD_W-1:0] W_CARR_PHASE = 6'd19;
  localparam logic [WORD_W-1:0] W_CODE_CHIP = 6'd20;
  localparam logic [WORD_W-1:0] W_CODE_FRAC = 6'd21;
  localparam logic [WORD_W-1:0] W_CODE_RATE = 6'd22;
  localparam logic [WORD_W-1:0] W_SEC_PHASE = 6'd23;
  localparam logic [WORD_W-1:0] W_FLAGS = 6'd24;
  localparam logic [WORD_W-1:0] W_SLEW = 6'd25;
  localparam logic [WORD_W-1:0] W_ACQ_SEARCH = 6'd26;
  localparam logic [WORD_W-1:0] W_ACQ_START = 6'd27;
  localparam logic [WORD_W-1:0] W_ACQ_BIN = 6'd28;
  localparam logic [WORD_W-1:0] W_ACQ_TEST = 6'd29;
  localparam logic [WORD_W-1:0] W_CMD = 6'd32;
  localparam logic [WORD_W-1:0] W_STATE = 6'd36;
  localparam logic [WORD_W-1:0] W_LAST_STATUS = 6'd37;
  localparam logic [WORD_W-1:0] W_CPL_COUNT = 6'd38;
  localparam logic [WORD_W-1:0] W_CN0 = 6'd39;

  // reset values of the Loop registers table in the note Loop processor arithmetic
  localparam logic [LOOP_WORDS-1:0][31:0] LOOP_RESET = {
    32'h0000_0000,
    32'h0000_0000,
    32'h2400_599A,
    32'h0800_01B8,
    32'h5005_8CA3,
    32'h0000_0512,
    32'h0800_22C0,
    32'h0BB7_07D5
  };

  // writable bits of each channel page word
  function automatic logic [31:0] chan_mask(input logic [WORD_W-1:0] word);
    case (word)
      W_CODE_LEN:     return 32'h0000_7FFF;
      W_SC_RATIO:     return 32'h0000_FFFF;
      W_LOOP0 + 6'd3: return 32'hFF0F_FFFF;
      W_SC_LEVEL:     return 32'h0000_0077;
      W_SPACING:      return 32'h00FF_FFFF;
      W_INTEG:        return 32'h0003_FFFF;
      W_REC_EN:       return 32'h0000_000F;
      W_PULL_IN:      return 32'h0000_FFFF;
      W_CODE_CHIP:    return 32'h0000_3FFF;
      W_SEC_PHASE:    return 32'h7F7F_7F7F;
      W_SLEW:         return 32'h03FF_FFFF;
      W_ACQ_SEARCH:   return 32'h3773_3F03;
      W_ACQ_START:    return 32'h0000_3FFF;
      W_ACQ_TEST:     return 32'h0000_00FF;
      default:        return (word < WORD_W'(RW_WORDS)) ? 32'hFFFF_FFFF : 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] chan_reset(input logic [WORD_W-1:0] word);
    case (word)
      W_CODE_LEN: return 32'd10230;
      W_SEC_LEN:  return 32'h6404_6414;
      W_SC_RATIO: return 32'h0000_1800;
      W_SC_LEVEL: return 32'h0000_0024;
      W_SPACING:  return 32'h0040_400D;
      W_INTEG:    return 32'h0001_0101;
      default: begin
        if (word >= W_LOOP0 && word < W_LOOP0 + WORD_W'(LOOP_WORDS)) begin
          return LOOP_RESET[word-W_LOOP0];
        end
        return 32'h0;
      end
    endcase
  endfunction

  // STAGING SNAPSHOT
  // One command queue entry: the CMD word and every staging register it needs.
  typedef struct packed {
    logic [OP_W-1:0]                 op;
    logic [TAG_W-1:0]                tag;
    logic                            cmd_rsvd;    // CMD [7:4] or [31:16] set
    logic                            flags_rsvd;  // ST_FLAGS [31:1] set
    logic                            sec_valid;
    logic [TIME_W-1:0]               start;
    logic [CARR_W-1:0]               carr_freq;
    logic [CARR_W-1:0]               carr_phase;
    logic [CHIP_W-1:0]               code_chip;
    logic [FRAC_W-1:0]               code_frac;
    logic [RATE_W-1:0]               code_rate;
    logic [NUM_CODES-1:0][SEC_W-1:0] sec_phase;
    logic [SLEW_W-1:0]               slew;
    logic [31:0]                     acq_search;
    logic [CHIP_W-1:0]               acq_start;
    logic [CARR_W-1:0]               acq_bin;
    logic [7:0]                      acq_ratio;
  } cmd_t;

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QPTR_W = 2;
  localparam int unsigned QCNT_W = 3;

  // SHADOW SETTINGS
  typedef struct packed {
    logic [LEN_W-1:0]                   code_len;
    logic [NUM_CODES-1:0][SECLEN_W-1:0] sec_len;
    logic [RATIO_W-1:0]                 ratio;
    logic [LVL_W-1:0]                   lvl_outer;
    logic [LVL_W-1:0]                   lvl_inner;
    logic [OFF_W-1:0]                   off_fb;
    logic [OFF_W-1:0]                   off_sb;
    logic [OFF_W-1:0]                   off_vel;
    logic [NINT_W-1:0]                  n_int;
    logic [NEXT_W-1:0]                  n_ext;
    logic                               sync_en;
    logic                               data_en;
    logic [LOOP_WORDS-1:0][31:0]        loop;
    logic [15:0]                        pull_in;
  } shadow_t;

  function automatic shadow_t shadow_of(input logic [RW_WORDS-1:0][31:0] page);
    shadow_t s;
    s.code_len  = page[W_CODE_LEN][LEN_W-1:0];
    s.sec_len   = page[W_SEC_LEN];
    s.ratio     = page[W_SC_RATIO][RATIO_W-1:0];
    s.lvl_outer = page[W_SC_LEVEL][2:0];
    s.lvl_inner = page[W_SC_LEVEL][6:4];
    s.off_fb    = page[W_SPACING][7:0];
    s.off_sb    = page[W_SPACING][15:8];
    s.off_vel   = page[W_SPACING][23:16];
    s.n_int     = page[W_INTEG][7:0];
    s.n_ext     = page[W_INTEG][15:8];
    s.sync_en   = page[W_INTEG][16];
    s.data_en   = page[W_INTEG][17];
    for (int n = 0; n < LOOP_WORDS; n++) begin
      s.loop[n] = page[32'(W_LOOP0)+n];
    end
    s.pull_in = page[W_PULL_IN][15:0];
    return s;
  endfunction

  function automatic cmd_t cmd_of(input logic [RW_WORDS-1:0][31:0] page, input logic [31:0] cmd);
    cmd_t e;
    e.op         = cmd[3:0];
    e.tag        = cmd[15:8];
    e.cmd_rsvd   = (cmd[7:4] != '0) || (cmd[31:16] != '0);
    e.flags_rsvd = page[W_FLAGS][31:1] != '0;
    e.sec_valid  = page[W_FLAGS][0];
    e.start      = {page[W_START_HI], page[W_START_LO]};
    e.carr_freq  = page[W_CARR_FREQ];
    e.carr_phase = page[W_CARR_PHASE];
    e.code_chip  = page[W_CODE_CHIP][CHIP_W-1:0];
    e.code_frac  = page[W_CODE_FRAC];
    e.code_rate  = page[W_CODE_RATE];
    for (int k = 0; k < NUM_CODES; k++) begin
      e.sec_phase[k] = page[W_SEC_PHASE][8*k+:SEC_W];
    end
    e.slew       = page[W_SLEW][SLEW_W-1:0];
    e.acq_search = page[W_ACQ_SEARCH];
    e.acq_start  = page[W_ACQ_START][CHIP_W-1:0];
    e.acq_bin    = page[W_ACQ_BIN];
    e.acq_ratio  = page[W_ACQ_TEST][7:0];
    return e;
  endfunction

  // COMPLETIONS
  // reason of an acquire whose handoff sample was too close or already passed
  localparam logic [3:0] RSN_HANDOFF_LATE = 4'd8;

  typedef struct packed {
    logic [OP_W-1:0]   op;
    logic [TAG_W-1:0]  tag;
    logic [3:0]        code;     // cpl_e
    logic [3:0]        reason;   // reason_e
    logic [TIME_W-1:0] time_at;
  } cpl_t;

  // per-channel view for registers and records
  typedef struct packed {
    logic [1:0]       state;
    logic [1:0]       mode;
    logic             in_flight;
    logic [GEN_W-1:0] gen;
    logic             sec_wipe;
    logic             locked;
    logic [15:0]      cn0;
    logic [19:0]      last_status;
    logic [31:0]      cpl_count;
  } chan_view_t;

  // RECORD SOURCES
  typedef struct packed {
    logic [CHAN_W-1:0] chan;
    logic [GEN_W-1:0]  gen;
    logic [7:0]        event_code;
    logic [31:0]       value;
    logic [TIME_W-1:0] time_at;
  } event_rec_t;

  // CHANNEL CONTEXT
  typedef enum logic [2:0] {
    PH_ARMED      = 3'd0,  // request at the NCO unit, start armed or commit pending
    PH_PULL       = 3'd1,  // track command committed, waiting for lock
    PH_ACQ        = 3'd2,  // acquisition requested
    PH_ACQ_CANCEL = 3'd3,  // acquisition cancel sent, waiting for the ack
    PH_FAILING    = 3'd4   // pull-in limit reached, release pending
  } phase_e;

  typedef struct packed {
    logic [1:0]                         state;
    logic [1:0]                         mode;
    logic [GEN_W-1:0]                   gen;
    logic                               locked;
    logic                               sec_wipe;
    logic [15:0]                        cn0;
    logic [19:0]                        last_status;
    logic [31:0]                        cpl_count;
    logic                               fl_valid;
    logic [OP_W-1:0]                    fl_op;
    logic [TAG_W-1:0]                   fl_tag;
    phase_e                             fl_phase;
    logic [1:0]                         fl_mode;
    logic                               fl_sec_valid;
    logic                               fl_handoff;
    logic                               fl_start;      // start of a stopped channel
    logic [15:0]                        pull_count;
    logic [15:0]                        pull_limit;
    logic [LEN_W-1:0]                   live_len;
    logic [NUM_CODES-1:0][SECLEN_W-1:0] live_sec_len;
    logic [RATE_W-1:0]                  live_rate;
    logic                               cpl_valid;
    cpl_t                               cpl;
  } ctx_t;

  // evaluator effect on the channel it serves
  typedef enum logic [3:0] {
    A_NONE,
    A_CPL_NEW,          // complete the command just evaluated
    A_SUPERSEDE,        // complete the command in flight as superseded
    A_ARM,              // start, mode change or retune requested
    A_ACQ_SENT,         // acquisition requested
    A_ACQ_CANCEL_SENT,
    A_RELEASED,         // release answered
    A_FAIL_RELEASED,    // pull-in failure release answered
    A_CANCEL_RESOLVE,   // cancel answered
    A_RES_REJECT,
    A_RES_FAIL,
    A_HANDOFF,
    A_RES_TLOAD         // result of a search that a time load met
  } action_e;

  // EVALUATOR
  typedef enum logic [3:0] {
    EV_IDLE,
    EV_READ,    // the head of the visited channel is read
    EV_ENTRY,
    EV_CHECK,
    EV_DECIDE,
    EV_END,
    EV_RES,
    EV_NCO_REQ,
    EV_NCO_RSP,
    EV_ACQ_REQ,
    EV_ACQ_CANCEL
  } ev_state_e;

  typedef enum logic [1:0] {
    WAIT_ARM,
    WAIT_RELEASE,
    WAIT_FAIL,
    WAIT_CANCEL
  } wait_e;

  // fields of the evaluated command and its settings that an action writes into the context
  typedef struct packed {
    logic [OP_W-1:0]                    op;
    logic [TAG_W-1:0]                   tag;
    logic [3:0]                         code;
    logic [3:0]                         reason;
    logic [1:0]                         arm_mode;
    logic [1:0]                         acq_mode;
    logic                               sec_valid;
    logic                               start;      // the channel was stopped
    logic [15:0]                        pull_in;
    logic [LEN_W-1:0]                   code_len;
    logic [NUM_CODES-1:0][SECLEN_W-1:0] sec_len;
    logic [RATE_W-1:0]                  code_rate;
  } action_arg_t;

  // The lead of a start sample is taken modulo 2^64 and bounded above, so that a sample that has
  // passed, even across a wrap of the receiver time, never reads as ahead.
  function automatic logic lead_in_window(input logic [TIME_W-1:0] lead);
    return lead >= TIME_W'(START_LEAD_SAMPLES) && lead <= START_RANGE_SAMPLES;
  endfunction

  function automatic logic op_is_track(input logic [OP_W-1:0] op);
    return op == OP_TRACK_JOINT || op == OP_TRACK_E5A || op == OP_TRACK_E5B;
  endfunction

  function automatic logic is_running(input logic [1:0] state);
    return state == ST_PULL_IN || state == ST_TRACKING;
  endfunction

  // REQUEST BUILDING
  // The builders take whole structs and read only some of their fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chan_cfg_t build_cfg(input shadow_t s, input cmd_t e, input ctx_t x,
                                          input logic start, input logic [1:0] mode);
    chan_cfg_t cfg;
    cfg               = '0;
    cfg.rep.code_len  = start ? s.code_len : x.live_len;
    cfg.rep.sec_len   = start ? s.sec_len : x.live_sec_len;
    cfg.rep.ratio     = s.ratio;
    cfg.rep.off_fb    = s.off_fb;
    cfg.rep.off_sb    = s.off_sb;
    cfg.rep.off_vel   = s.off_vel;
    cfg.rep.lvl_outer = s.lvl_outer;
    cfg.rep.lvl_inner = s.lvl_inner;
    cfg.n_int         = s.n_int;
    cfg.sync_en       = s.sync_en;
    cfg.data_en       = s.data_en;
    cfg.sec_valid     = e.sec_valid;
    cfg.sec_phase     = e.sec_phase;
    cfg.start_time    = e.start;
    cfg.carr_phase    = e.carr_phase;
    cfg.carr_freq     = e.carr_freq;
    cfg.code_chip     = e.code_chip;
    cfg.code_frac     = e.code_frac;
    cfg.code_rate     = e.code_rate;
    cfg.slew          = (e.op == OP_RETUNE) ? e.slew : '0;
    cfg.mode          = mode;
    return cfg;
  endfunction

  function automatic loop_cfg_t build_loop(input shadow_t s, input ctx_t x, input logic start,
                                           input logic sec_valid, input logic [1:0] mode);
    loop_cfg_t l;
    l.word      = s.loop;
    l.mode      = mode;
    l.n_int     = s.n_int;
    l.n_ext     = s.n_ext;
    l.sync_en   = s.sync_en;
    l.data_en   = s.data_en;
    l.sec_valid = sec_valid;
    l.off_fb    = s.off_fb;
    l.off_sb    = s.off_sb;
    l.ratio     = s.ratio;
    l.sec_len   = start ? s.sec_len : x.live_sec_len;
    return l;
  endfunction

  function automatic cmd_t handoff_entry(input acq_res_t r);
    cmd_t e;
    e           = '0;
    e.op        = OP_ACQUIRE;
    e.start     = r.time_at;
    e.carr_freq = r.carr_freq;
    e.code_chip = r.code_chip;
    e.code_frac = r.code_frac;
    e.code_rate = r.code_rate;
    return e;
  endfunction

  function automatic acq_req_t build_acq(input logic [CHAN_W-1:0] chan, input shadow_t s,
                                         input cmd_t e);
    acq_req_t a;
    logic sideband;
    sideband     = e.acq_search[26];
    a.chan       = chan;
    a.tag        = e.tag;
    a.blocks_m1  = e.acq_search[1:0];
    a.bins_m1    = e.acq_search[13:8];
    a.tcoh_m1    = e.acq_search[17:16];
    a.nnc_m1     = e.acq_search[22:20];
    a.stages     = e.acq_search[25:24];
    a.sideband   = sideband;
    a.mode       = e.acq_search[29:28];
    a.start_chip = e.acq_start;
    a.carr_freq  = e.carr_freq;
    a.bin_step   = e.acq_bin;
    a.code_rate  = e.code_rate;
    a.ratio      = e.acq_ratio;
    a.sec_valid  = e.sec_valid;
    a.sec_phase  = sideband ? e.sec_phase[CODE_BQ] : e.sec_phase[CODE_AQ];
    a.sec_len    = sideband ? s.sec_len[CODE_BQ] : s.sec_len[CODE_AQ];
    a.code_len   = s.code_len;
    return a;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
