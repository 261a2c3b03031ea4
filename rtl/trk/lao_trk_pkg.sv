// Loop processor widths, state layout and helper functions.
package lao_trk_pkg;
  import lao_pkg::*;

  // WIDTHS
  localparam int unsigned SUM_W = 40;  // extended tap sums
  localparam int unsigned ANG_W = 16;  // angles, 2^-16 cycle
  localparam int unsigned MAG_W = 44;  // CORDIC vector width
  localparam int unsigned FILT_W = 40;  // filter states
  localparam int unsigned QUO_W = 28;  // divider quotient
  localparam int unsigned DIVY_W = 42;  // divider dividend, signed
  localparam int unsigned DIVX_W = 27;  // divider divisor
  localparam int unsigned MULA_W = 33;  // multiplier operand a, signed
  localparam int unsigned MULB_W = 17;  // multiplier operand b, unsigned
  localparam int unsigned PROD_W = MULA_W + MULB_W;
  localparam int unsigned ECNT_W = 27;
  localparam int unsigned WCNT_W = 9;
  localparam int unsigned ASUM_W = 52;
  localparam int unsigned LSUM_W = 32;
  localparam int unsigned ISUM_W = 50;  // in-phase prompt sum, signed
  localparam int unsigned NUM_PILOT_TAPS = 9;
  localparam int unsigned SEC_MAX = 128;
  localparam int unsigned CORDIC_STAGES = 14;
  localparam int unsigned WL_MAX = 8;
  localparam int unsigned SRUN_W = 36;  // side-peak sum of a confirmation run, signed
  localparam int unsigned SRUN_LOG = 5;  // log2 of the windows in a confirmation run

  // pilot taps kept in the extended sums, in this order
  localparam logic [3:0] PILOT_TAP[NUM_PILOT_TAPS] = '{
      4'd1,
      4'd2,
      4'd3,
      4'd5,
      4'd6,
      4'd7,
      4'd8,
      4'd9,
      4'd10
  };

  typedef struct packed {
    logic signed [SUM_W-1:0] i;
    logic signed [SUM_W-1:0] q;
  } sum_t;

  typedef struct packed {
    logic              open;
    logic [TIME_W-1:0] time_at;
    sum_t              total;
  } sym_state_t;

  // CHANNEL STATE
  typedef struct packed {
    logic signed [FILT_W-1:0]  w2;
    logic signed [FILT_W-1:0]  w3;
    logic signed [FILT_W-1:0]  v2;
    logic signed [CARR_W-1:0]  carr_base;
    logic [RATE_W-1:0]         rate_base;
    logic signed [CARR_W-1:0]  last_carr;
    logic [RATE_W-1:0]         last_rate;
    logic                      stage;
    logic                      prev_valid;
    logic signed [ANG_W-1:0]   phi_prev;
    logic [MAG_W-1:0]          mag_prev;
    logic [NEXT_W-1:0]         ext_cnt;
    logic [ECNT_W-1:0]         ext_count;
    sum_t [NUM_PILOT_TAPS-1:0] ext_sum;
    logic [WCNT_W-1:0]         win_cnt;
    logic [WCNT_W-1:0]         sp_cnt;
    logic [ASUM_W-1:0]         a_sum;
    logic [ASUM_W-1:0]         d_sum;
    logic signed [ISUM_W-1:0]  i_sum;
    logic [LSUM_W-1:0]         fe_sum;
    logic [LSUM_W-1:0]         ce_sum;
    logic signed [LSUM_W-1:0]  sp_sum;
    logic signed [SRUN_W-1:0]  sp_run;
    logic [SRUN_LOG-1:0]       sp_wins;  // full joint pilot windows in the run
    logic                      sp_main;  // main peak confirmed
    logic                      plock;
    logic                      flock;
    logic                      clock;
    logic                      locked;
    logic                      missed;  // neither phase nor frequency lock in the last window
    logic                      synced;
    logic [SEC_MAX-1:0]        hist;
    logic [SEC_MAX-1:0]        hist_valid;
    sym_state_t [1:0]          sym;
  } trk_state_t;

  // LOOP REGISTER FIELDS
  typedef struct packed {
    logic [15:0] k1;
    logic [15:0] k2;
    logic [15:0] k3;
    logic [15:0] f1;
    logic [15:0] c1;
    logic [15:0] c2;
    logic [15:0] aid;
    logic [3:0]  wl;
    logic [7:0]  sync_th;
    logic [15:0] pth;
    logic [15:0] fth;
    logic [15:0] cth;
    logic [15:0] spth;
  } coef_t;

  // LOOP6 and LOOP7 are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic coef_t unpack_coef(input logic [LOOP_WORDS-1:0][31:0] word);
    coef_t c;
    c.k1      = word[0][15:0];
    c.k2      = word[0][31:16];
    c.k3      = word[1][15:0];
    c.f1      = word[1][31:16];
    c.c1      = word[2][15:0];
    c.c2      = word[2][31:16];
    c.aid     = word[3][15:0];
    c.wl      = (word[3][19:16] > 4'(WL_MAX)) ? 4'(WL_MAX) : word[3][19:16];
    c.sync_th = word[3][31:24];
    c.pth     = word[4][15:0];
    c.fth     = word[4][31:16];
    c.cth     = word[5][15:0];
    c.spth    = word[5][31:16];
    return c;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ANGLE HELPERS
  function automatic logic signed [ANG_W-1:0] fold(input logic signed [ANG_W-1:0] a);
    if (a >= 16'sh4000) return a - 16'sh8000;
    if (a < -16'sh4000) return a + 16'sh8000;
    return a;
  endfunction

  function automatic logic folds(input logic signed [ANG_W-1:0] a);
    return (a >= 16'sh4000) || (a < -16'sh4000);
  endfunction

  // LOGARITHM
  // Base-2 logarithm in unsigned 8.8, with a 16-entry correction of the linear mantissa.
  function automatic logic [15:0] log2_q88(input logic [63:0] v);
    logic [7:0] corr[16];
    logic [5:0] k;
    logic [7:0] m;
    corr = '{
        8'd3,
        8'd9,
        8'd14,
        8'd17,
        8'd20,
        8'd21,
        8'd22,
        8'd22,
        8'd21,
        8'd20,
        8'd18,
        8'd16,
        8'd13,
        8'd10,
        8'd6,
        8'd2
    };
    if (v == '0) return '0;
    k = '0;
    for (int b = 0; b < 64; b++) begin
      if (v[b]) k = 6'(b);
    end
    m = (k >= 6'd8) ? 8'(v >> (k - 6'd8)) : 8'(v << (6'd8 - k));
    return {2'b00, k, 8'h00} + 16'(m) + 16'(corr[m[7:4]]);
  endfunction

  // position of the highest set bit plus one
  function automatic logic [5:0] bitlen(input logic [MAG_W:0] v);
    logic [5:0] n;
    n = '0;
    for (int b = 0; b <= MAG_W; b++) begin
      if (v[b]) n = 6'(b + 1);
    end
    return n;
  endfunction

  // Filter sums are formed four bits wider and then saturated to 40 bits.
  function automatic logic signed [FILT_W-1:0] sat40(input logic signed [FILT_W+3:0] x);
    if (x > 44'sh07F_FFFF_FFFF) return {1'b0, {(FILT_W - 1) {1'b1}}};
    if (x < -44'sh080_0000_0000) return {1'b1, {(FILT_W - 1) {1'b0}}};
    return x[FILT_W-1:0];
  endfunction

endpackage
