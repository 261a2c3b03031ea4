// Shared widths, encodings and record layouts of the Laon-GNSS tracking block.
package lao_pkg;

  // BUILD LIMITS
  localparam int unsigned MAX_ENGINES  = 8;
  localparam int unsigned SLOTS        = 3;
  localparam int unsigned MAX_CHANNELS = MAX_ENGINES * SLOTS;
  localparam int unsigned CHAN_W       = 5;
  localparam int unsigned SLOT_W       = 2;
  localparam logic [15:0] VERSION      = 16'h0100;
  localparam logic [31:0] ID_VALUE     = 32'h4C41_4F45;  // "LAOE"

  // SAMPLES
  localparam int unsigned ADC_W = 8;
  localparam int unsigned SMP_W = 4;
  localparam int unsigned WIPE_W = 7;          // wiped sample component, -32 to 32

  typedef struct packed {
    logic signed [SMP_W-1:0] i;
    logic signed [SMP_W-1:0] q;
  } smp_t;

  // NCO AND CODE PHASE
  localparam int unsigned TIME_W   = 64;
  localparam int unsigned CARR_W   = 32;       // carrier phase fraction and frequency word
  localparam int unsigned CYCLE_W  = 32;       // whole carrier cycles
  localparam int unsigned CIDX_W   = 4;        // wipeoff phase index, 16 phases
  localparam int unsigned CHIP_W   = 14;
  localparam int unsigned FRAC_W   = 32;
  localparam int unsigned RATE_W   = 32;
  localparam int unsigned LEN_W    = 15;       // code length 1 to 16384
  localparam int unsigned EPOCH_W  = 32;
  localparam int unsigned NUM_CODES = 4;
  localparam int unsigned SEC_W    = 7;        // secondary index 0 to 127
  localparam int unsigned SECLEN_W = 8;        // secondary length 1 to 128
  localparam int unsigned RATIO_W  = 16;       // subcarrier ratio, unsigned Q4.12
  localparam int unsigned RATIO_FRAC = 12;
  localparam int unsigned SCP_W    = 28;       // subcarrier phase, cycles x 2^28
  localparam int unsigned SCIDX_W  = 3;        // eight subcarrier phases
  localparam int unsigned OFF_W    = 8;        // tap half spacing, 1/256 chip, 8 to 128
  localparam int unsigned LVL_W    = 3;        // subcarrier level 0 to 4
  localparam int unsigned NINT_W   = 8;        // epochs per dump 1 to 255
  localparam int unsigned NEXT_W   = 8;        // dumps per extended sum 1 to 128
  localparam int unsigned SLEW_W   = 26;       // code slew, signed, 2^-24 chip
  localparam int unsigned SLEW_FRAC = 24;
  localparam int unsigned GEN_W    = 8;
  localparam int unsigned CNT_W    = 20;       // samples per dump

  // code numbers, also the lane order inside a code RAM word
  localparam int unsigned CODE_AI = 0;         // E5a-I data
  localparam int unsigned CODE_AQ = 1;         // E5a-Q pilot
  localparam int unsigned CODE_BI = 2;         // E5b-I data
  localparam int unsigned CODE_BQ = 3;         // E5b-Q pilot

  // dump limits in samples
  localparam int unsigned DUMP_MIN_SAMPLES = 4096;
  localparam int unsigned DUMP_MAX_SAMPLES = (1 << 19) - 1;

  // TAPS
  localparam int unsigned NUM_TAPS_MAX = 13;
  localparam int unsigned TAP_W        = 4;
  localparam int unsigned ACC_W        = 28;
  localparam int unsigned REP_W        = 5;    // replica component, -8 to 8

  typedef enum logic [TAP_W-1:0] {
    TAP_FB_VE = 4'd0,
    TAP_FB_E  = 4'd1,
    TAP_FB_P  = 4'd2,
    TAP_FB_L  = 4'd3,
    TAP_FB_VL = 4'd4,
    TAP_A_E   = 4'd5,
    TAP_A_P   = 4'd6,
    TAP_A_L   = 4'd7,
    TAP_B_E   = 4'd8,
    TAP_B_P   = 4'd9,
    TAP_B_L   = 4'd10,
    TAP_AD_P  = 4'd11,
    TAP_BD_P  = 4'd12
  } tap_e;

  // taps present in a build, bit n for tap n
  function automatic logic [NUM_TAPS_MAX-1:0] tap_mask(input bit vevl_en, input bit data_en);
    logic [NUM_TAPS_MAX-1:0] mask;
    mask = '1;
    if (!vevl_en) begin
      mask[TAP_FB_VE] = 1'b0;
      mask[TAP_FB_VL] = 1'b0;
    end
    if (!data_en) begin
      mask[TAP_AD_P] = 1'b0;
      mask[TAP_BD_P] = 1'b0;
    end
    return mask;
  endfunction

  function automatic int unsigned num_taps(input bit vevl_en, input bit data_en);
    return NUM_TAPS_MAX - (vevl_en ? 0 : 2) - (data_en ? 0 : 2);
  endfunction

  typedef struct packed {
    logic signed [REP_W-1:0] re;
    logic signed [REP_W-1:0] im;
  } rep_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } acc_t;

  // CHANNEL STATE, MODES AND COMMANDS
  typedef enum logic [1:0] {
    ST_IDLE      = 2'd0,
    ST_ACQUIRING = 2'd1,
    ST_PULL_IN   = 2'd2,
    ST_TRACKING  = 2'd3
  } chan_state_e;

  typedef enum logic [1:0] {
    MODE_JOINT = 2'd0,
    MODE_E5A   = 2'd1,
    MODE_E5B   = 2'd2
  } track_mode_e;

  localparam int unsigned OP_W  = 4;
  localparam int unsigned TAG_W = 8;

  typedef enum logic [OP_W-1:0] {
    OP_ACQUIRE     = 4'd1,
    OP_TRACK_JOINT = 4'd2,
    OP_TRACK_E5A   = 4'd3,
    OP_TRACK_E5B   = 4'd4,
    OP_RETUNE      = 4'd5,
    OP_RELEASE     = 4'd6
  } opcode_e;

  typedef enum logic [3:0] {
    CPL_DONE       = 4'd0,
    CPL_REJECTED   = 4'd1,
    CPL_SUPERSEDED = 4'd2,
    CPL_FAILED     = 4'd3
  } cpl_e;

  typedef enum logic [3:0] {
    RSN_NONE         = 4'd0,
    RSN_ILLEGAL      = 4'd1,
    RSN_RESERVED     = 4'd2,
    RSN_RANGE        = 4'd3,
    RSN_NO_DETECTION = 4'd4,
    RSN_LOSS_OF_LOCK = 4'd5,
    RSN_NO_ACQ       = 4'd6,
    RSN_TIME_LOAD    = 4'd7
  } reason_e;

  // RECORDS
  localparam int unsigned REC_TYPE_W = 4;
  localparam int unsigned REC_LEN_W  = 8;

  typedef enum logic [REC_TYPE_W-1:0] {
    REC_DUMP   = 4'd1,
    REC_MEAS   = 4'd2,
    REC_STATUS = 4'd3,
    REC_ACQ    = 4'd4,
    REC_SYMBOL = 4'd5,
    REC_EVENT  = 4'd6
  } rec_type_e;

  typedef enum logic [7:0] {
    EVT_LOCK        = 8'd1,
    EVT_LOSS        = 8'd2,
    EVT_SYNC        = 8'd3,
    EVT_SIDE_PEAK   = 8'd4,
    EVT_LATE_UPDATE = 8'd5
  } event_e;

  // header word: type, length in words including the header, channel, generation, sequence
  typedef struct packed {
    logic [REC_TYPE_W-1:0] rtype;
    logic [3:0]            rsvd;
    logic [REC_LEN_W-1:0]  len;
    logic [7:0]            chan;
    logic [7:0]            gen;
    logic [31:0]           seq;
  } rec_hdr_t;

  // PER-CHANNEL CONFIGURATION
  // Replica settings, held by lao_rep for each channel from the tick that loads them.
  typedef struct packed {
    logic [LEN_W-1:0]                    code_len;
    logic [NUM_CODES-1:0][SECLEN_W-1:0]  sec_len;
    logic [RATIO_W-1:0]                  ratio;
    logic [OFF_W-1:0]                    off_fb;
    logic [OFF_W-1:0]                    off_sb;
    logic [OFF_W-1:0]                    off_vel;
    logic [LVL_W-1:0]                    lvl_outer;
    logic [LVL_W-1:0]                    lvl_inner;
  } rep_cfg_t;

  // Everything a command hands to the NCO unit for one channel.
  typedef struct packed {
    rep_cfg_t                            rep;
    logic [NINT_W-1:0]                   n_int;
    logic                                sync_en;      // search the secondary phase before N_int dumps
    logic                                data_en;      // data taps in use, N_int aligned to data symbols
    logic                                sec_valid;    // secondary phase supplied
    logic [NUM_CODES-1:0][SEC_W-1:0]     sec_phase;
    logic [TIME_W-1:0]                   start_time;
    logic [CARR_W-1:0]                   carr_phase;
    logic signed [CARR_W-1:0]            carr_freq;
    logic [CHIP_W-1:0]                   code_chip;
    logic [FRAC_W-1:0]                   code_frac;
    logic [RATE_W-1:0]                   code_rate;
    logic signed [SLEW_W-1:0]            slew;
    logic [1:0]                          mode;         // track_mode_e
  } chan_cfg_t;

  // Loop settings committed with a command, read by lao_trk on the first dump of a generation.
  localparam int unsigned LOOP_WORDS = 8;

  typedef struct packed {
    logic [LOOP_WORDS-1:0][31:0]         word;         // LOOP0 to LOOP7 registers
    logic [1:0]                          mode;         // track_mode_e
    logic [NINT_W-1:0]                   n_int;
    logic [NEXT_W-1:0]                   n_ext;
    logic                                sync_en;
    logic                                data_en;
    logic                                sec_valid;
    logic [OFF_W-1:0]                    off_fb;
    logic [OFF_W-1:0]                    off_sb;
    logic [RATIO_W-1:0]                  ratio;
    logic [NUM_CODES-1:0][SECLEN_W-1:0]  sec_len;
  } loop_cfg_t;

  // CONTROL TO NCO REQUESTS
  typedef enum logic [2:0] {
    NREQ_START   = 3'd1,   // stopped channel: load phase and rates, run from start_time
    NREQ_MODE    = 3'd2,   // running channel: new settings at the next boundary, phase and rates kept
    NREQ_RETUNE  = 3'd3,   // running channel: new settings, rates and slew at the next boundary
    NREQ_RELEASE = 3'd4,   // stop now, discard the partial integration
    NREQ_CANCEL  = 3'd5    // withdraw an armed start or pending commit
  } nco_req_e;

  typedef enum logic [1:0] {
    NRSP_ARMED     = 2'd0, // start armed or commit pending
    NRSP_CANCELLED = 2'd1, // nothing was pending, or the pending item was withdrawn
    NRSP_COMMITTED = 2'd2, // the pending item had already taken effect
    NRSP_RELEASED  = 2'd3
  } nco_rsp_e;

  typedef struct packed {
    logic [CHAN_W-1:0]  chan;
    logic [2:0]         kind;  // nco_req_e
    chan_cfg_t          cfg;
  } nco_req_t;

  typedef struct packed {
    logic [CHAN_W-1:0]  chan;
    logic [1:0]         result;    // nco_rsp_e
    logic [GEN_W-1:0]   gen;       // generation in force after the answer
    logic [TIME_W-1:0]  time_at;   // commit sample, with NRSP_COMMITTED
  } nco_rsp_t;

  // commit notice: an armed start or pending commit took effect on a sample
  typedef struct packed {
    logic [CHAN_W-1:0]  chan;
    logic [GEN_W-1:0]   gen;
    logic               failed;    // armed start dropped by a receiver time load
    logic [TIME_W-1:0]  time_at;
  } nco_commit_t;

  // SLOT PIPELINE
  // Global part of a slot cycle, the same for every engine.
  typedef struct packed {
    logic               valid;
    logic [SLOT_W-1:0]  slot;
    smp_t               smp;
    logic [TIME_W-1:0]  time_at;   // receiver time of this sample
  } slot_t;

  // Per-engine part of a slot cycle, channel 3 x engine + slot.
  typedef struct packed {
    logic                               run;        // NCO running: window and replica in use
    logic                               prefill;    // start armed: fill the window around chip
    logic                               cfg_load;   // take rep_cfg_t from the tick's engine cfg bus
    logic [CHIP_W-1:0]                  chip;
    logic [FRAC_W-1:0]                  frac;
    logic [SCP_W-1:0]                   scp;        // prompt subcarrier phase
    logic signed [2:0]                  chip_step;  // chip index change since the channel's previous sample, -1 to 2
    logic                               epoch;
    logic [NUM_CODES-1:0][SEC_W-1:0]    sec_idx;
    logic                               sec_wipe;   // apply secondary chips to the replica
    logic [CIDX_W-1:0]                  carr_idx;
    logic                               acc;        // accumulate this sample
    logic                               istart;     // first sample of an integration
    logic                               dump;       // emit the integration that ended before this sample
    logic                               first;      // integration is the first of its generation
    logic [GEN_W-1:0]                   gen;
    logic signed [CARR_W-1:0]           carr_freq;
    logic [RATE_W-1:0]                  code_rate;
  } tick_t;

  // replica latency from a tick to its replica at lao_corr
  localparam int unsigned REP_LAT = 5;

  // DUMPS
  typedef struct packed {
    logic [CHAN_W-1:0]                  chan;
    logic [GEN_W-1:0]                   gen;
    logic                               first;
    logic                               sat;
    logic                               sec_wipe;
    logic [CNT_W-1:0]                   count;
    logic [TIME_W-1:0]                  time_at;    // first sample
    logic [NUM_CODES-1:0][SEC_W-1:0]    sec_idx;    // at the first sample
    logic signed [CARR_W-1:0]           carr_freq;
    logic [RATE_W-1:0]                  code_rate;
    acc_t [NUM_TAPS_MAX-1:0]            taps;
  } dump_t;

  // LOOP UPDATES
  typedef struct packed {
    logic [CHAN_W-1:0]                  chan;
    logic [GEN_W-1:0]                   gen;
    logic signed [CARR_W-1:0]           carr_freq;
    logic [RATE_W-1:0]                  code_rate;
    logic signed [SLEW_W-1:0]           slew;       // code phase step at the boundary
    logic                               half_cycle; // add half a carrier cycle at the boundary
    logic                               sync;       // secondary phase found
    logic [NUM_CODES-1:0][SEC_W-1:0]    sec_adj;    // with sync, added to the secondary indices
  } upd_t;

  // loop processor reports to control
  typedef enum logic [2:0] {
    RPT_LOCK   = 3'd1,   // phase and code lock reached
    RPT_LOSS   = 3'd2,   // lock lost
    RPT_SYNC   = 3'd3,   // secondary phase found
    RPT_SIDE   = 3'd4,   // side-peak correction issued
    RPT_CN0    = 3'd5,   // new C/N0 estimate
    RPT_LATE   = 3'd6    // update missed its boundary
  } rpt_kind_e;

  typedef struct packed {
    logic [CHAN_W-1:0]  chan;
    logic [GEN_W-1:0]   gen;
    logic [2:0]         kind;      // rpt_kind_e
    logic [31:0]        value;     // C/N0 as 8.8 dB-Hz, side-peak multiple, lock bits
    logic [TIME_W-1:0]  time_at;   // first sample of the dump behind the report
  } report_t;

  typedef struct packed {
    logic [CHAN_W-1:0]        chan;
    logic [GEN_W-1:0]         gen;
    logic                     code;      // 0 E5a-I, 1 E5b-I
    logic [TIME_W-1:0]        time_at;   // first sample of the symbol
    logic signed [39:0]       sum_i;
    logic signed [39:0]       sum_q;
  } symbol_t;

  // MEASUREMENT LATCH
  typedef struct packed {
    logic                               running;
    logic [GEN_W-1:0]                   gen;
    logic [CYCLE_W-1:0]                 carr_cycles;
    logic [CARR_W-1:0]                  carr_phase;
    logic signed [CARR_W-1:0]           carr_freq;
    logic [CHIP_W-1:0]                  chip;
    logic [FRAC_W-1:0]                  frac;
    logic [RATE_W-1:0]                  code_rate;
    logic [EPOCH_W-1:0]                 epochs;
    logic [NUM_CODES-1:0][SEC_W-1:0]    sec_idx;
  } meas_t;

  // ACQUISITION
  typedef struct packed {
    logic [CHAN_W-1:0]        chan;
    logic [TAG_W-1:0]         tag;
    logic [1:0]               blocks_m1;    // code blocks of 256 phases, minus one
    logic [5:0]               bins_m1;      // Doppler bins, minus one
    logic [1:0]               tcoh_m1;      // coherent code periods, minus one
    logic [2:0]               nnc_m1;       // noncoherent steps, minus one
    logic [1:0]               stages;       // halfband stages 0 to 2
    logic                     sideband;     // 0 E5a, 1 E5b
    logic [1:0]               mode;         // track mode after handoff
    logic [CHIP_W-1:0]        start_chip;   // first code phase searched
    logic signed [CARR_W-1:0] carr_freq;    // aided Doppler, centre bin
    logic signed [CARR_W-1:0] bin_step;     // bin spacing, carrier word
    logic [RATE_W-1:0]        code_rate;    // aided code rate
    logic [7:0]               ratio;        // peak to second peak, Q4.4
    logic                     sec_valid;
    logic [SEC_W-1:0]         sec_phase;    // pilot secondary index at the first capture
    logic [SECLEN_W-1:0]      sec_len;      // pilot secondary length
    logic [LEN_W-1:0]         code_len;
  } acq_req_t;

  typedef struct packed {
    logic [CHAN_W-1:0]        chan;
    logic [TAG_W-1:0]         tag;
    logic                     range_err;    // request rejected as out of range, nothing searched
    logic                     detected;
    logic [CHIP_W-1:0]        code_chip;    // handoff phase at time_at
    logic [FRAC_W-1:0]        code_frac;
    logic signed [CARR_W-1:0] carr_freq;    // winning bin
    logic [RATE_W-1:0]        code_rate;
    logic [TIME_W-1:0]        time_at;      // sample at which the phase holds
    logic [15:0]              peak;
    logic [15:0]              second;
    logic [9:0]               peak_delay;
    logic [5:0]               peak_bin;
  } acq_res_t;

  // TIMING CONSTANTS
  localparam int unsigned START_LEAD_SAMPLES  = 64;        // minimum start sample lead
  localparam int unsigned MEAS_HOLDOFF        = 1024;      // samples from one measurement to the next
  localparam logic [TIME_W-1:0] START_RANGE_SAMPLES = 64'd1 << 32;
  localparam int unsigned NCO_RSP_BOUND      = 8;         // cycles from request to answer
  localparam int unsigned EVAL_BOUND         = 64;        // cycles from queue head to evaluation while the stream accepts

  // RECEIVER TIME ARITHMETIC
  // Synthesis builds a plain + 1, >= or - on 64 bits as a ripple chain that takes most of the cycle,
  // so these form their carries and compares over nibbles and merge them in a tree.
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned NIBBLES = TIME_W / NIBBLE_W;
  localparam int unsigned MERGE_LEVELS = $clog2(NIBBLES);

  function automatic logic [TIME_W-1:0] time_increment(input logic [TIME_W-1:0] value);
    logic [NIBBLES-1:0] all_ones;
    logic [NIBBLES-1:0] carry_in;
    logic [TIME_W-1:0] sum;
    for (int n = 0; n < NIBBLES; n++) begin
      all_ones[n] = &value[n*NIBBLE_W+:NIBBLE_W];
    end

    // carry into each nibble, a prefix AND of the nibbles below
    for (int n = 0; n < NIBBLES; n++) begin
      carry_in[n] = &(all_ones | ~((NIBBLES'(1) << n) - NIBBLES'(1)));
    end

    for (int n = 0; n < NIBBLES; n++) begin
      sum[n*NIBBLE_W+:NIBBLE_W] = value[n*NIBBLE_W+:NIBBLE_W] + NIBBLE_W'(carry_in[n]);
    end
    return sum;
  endfunction

  // later >= earlier, unsigned
  function automatic logic time_reached(input logic [TIME_W-1:0] later,
                                        input logic [TIME_W-1:0] earlier);
    logic [NIBBLES-1:0] greater;
    logic [NIBBLES-1:0] equal;
    for (int n = 0; n < NIBBLES; n++) begin
      greater[n] = later[n*NIBBLE_W+:NIBBLE_W] > earlier[n*NIBBLE_W+:NIBBLE_W];
      equal[n]   = later[n*NIBBLE_W+:NIBBLE_W] == earlier[n*NIBBLE_W+:NIBBLE_W];
    end

    // merge neighbours, the upper one deciding unless it is equal
    for (int level = 0; level < MERGE_LEVELS; level++) begin
      for (int n = 0; n < (NIBBLES >> (level + 1)); n++) begin
        greater[n] = greater[2*n+1] || (equal[2*n+1] && greater[2*n]);
        equal[n]   = equal[2*n+1] && equal[2*n];
      end
    end
    return greater[0] || equal[0];
  endfunction

  // later - earlier modulo 2^64. A nibble passes the borrow on when the two nibbles are equal and
  // stops it when later is greater, which gives the carries of later + ~earlier + 1 from one prefix tree.
  function automatic logic [TIME_W-1:0] time_difference(input logic [TIME_W-1:0] later,
                                                         input logic [TIME_W-1:0] earlier);
    logic [NIBBLES-1:0] carry;
    logic [NIBBLES-1:0] equal;
    logic [NIBBLE_W-1:0] exact;
    logic [NIBBLE_W-1:0] borrowed;
    logic [TIME_W-1:0] difference;
    for (int n = 0; n < NIBBLES; n++) begin
      carry[n] = later[n*NIBBLE_W+:NIBBLE_W] > earlier[n*NIBBLE_W+:NIBBLE_W];
      equal[n] = later[n*NIBBLE_W+:NIBBLE_W] == earlier[n*NIBBLE_W+:NIBBLE_W];
    end
    carry[0] = carry[0] || equal[0];
    equal[0] = 1'b0;

    // carry out of nibbles 0 to n, upper positions first so that each reads the level below
    for (int level = 0; level < MERGE_LEVELS; level++) begin
      for (int n = NIBBLES - 1; n >= (1 << level); n--) begin
        carry[n] = carry[n] || (equal[n] && carry[n-(1<<level)]);
        equal[n] = equal[n] && equal[n-(1<<level)];
      end
    end

    // Both nibble differences are formed and the carry only selects one. With the carry fed into
    // the nibble subtract, synthesis shared it with the compares and rebuilt a ripple chain.
    difference[NIBBLE_W-1:0] = later[NIBBLE_W-1:0] - earlier[NIBBLE_W-1:0];
    for (int n = 1; n < NIBBLES; n++) begin
      exact    = later[n*NIBBLE_W+:NIBBLE_W] - earlier[n*NIBBLE_W+:NIBBLE_W];
      borrowed = later[n*NIBBLE_W+:NIBBLE_W] + ~earlier[n*NIBBLE_W+:NIBBLE_W];
      difference[n*NIBBLE_W+:NIBBLE_W] = carry[n-1] ? exact : borrowed;
    end
    return difference;
  endfunction

endpackage
