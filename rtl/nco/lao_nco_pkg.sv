// Channel state and pipeline records of the NCO lane.
package lao_nco_pkg;
  import lao_pkg::*;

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
    logic [FRAC_W+1:0] slewed_cfg;   // fraction with the retune slew, and its chip carry
    logic [FRAC_W+1:0] slewed_upd;   // same with the loop update slew
    logic [EPOCH_W-1:0] epochs_down;  // epoch count minus one
    logic [EPOCH_W-1:0] epochs_up;    // plus one
    logic [EPOCH_W-1:0] epochs_up2;   // plus two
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
    logic                               frac_carry;    // chip carry of the coming advance
    logic [EPOCH_W-1:0]                 epochs;
    logic [EPOCH_W-1:0]                 epochs_inc;    // epochs + 1
    logic [EPOCH_W-1:0]                 e_end_cur;     // E0 + N, integration starting here
    logic [EPOCH_W-1:0]                 e_end_pend;    // same with the pending N
    logic                               align_check;   // N may take the pending value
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

  // CARRIER PHASE ADD
  // The fraction add feeds the cycle count select, so its upper half is formed for both carries.
  localparam int unsigned CARR_HALF_W = CARR_W / 2;

  function automatic logic [CARR_W:0] phase_add(input logic [CARR_W-1:0] phase,
                                                input logic [CARR_W-1:0] freq);
    logic [CARR_HALF_W:0] low;
    logic [CARR_HALF_W:0] high;
    logic [CARR_HALF_W:0] high_carried;
    low          = {1'b0, phase[CARR_HALF_W-1:0]} + {1'b0, freq[CARR_HALF_W-1:0]};
    high         = {1'b0, phase[CARR_W-1:CARR_HALF_W]} + {1'b0, freq[CARR_W-1:CARR_HALF_W]};
    high_carried = {1'b0, phase[CARR_W-1:CARR_HALF_W]} + {1'b0, freq[CARR_W-1:CARR_HALF_W]} +
                   (CARR_HALF_W + 1)'(1);
    return low[CARR_HALF_W] ? {high_carried, low[CARR_HALF_W-1:0]} : {high, low[CARR_HALF_W-1:0]};
  endfunction

endpackage
