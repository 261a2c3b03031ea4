// Lock detectors and C/N0 estimate of the loop datapath, with their window sums and reports.
module lao_trk_lock
  import lao_pkg::*;
  import lao_trk_pkg::*;
(
  input logic clk,

  // STEPS
  input  logic prompt_step,  // prompt taps held, in-phase term taken
  input  logic term_step,
  input  logic window_step,  // filter sums written, window sums advance
  input  logic log_step,
  input  logic cn0_step,
  input  logic report_step,  // side-peak decision known, lock decided
  input  logic win_close,
  output logic log_done,

  // OPERANDS
  // Only the lock thresholds and the window length are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input coef_t                    coef,
  /* verilator lint_on UNUSEDSIGNAL */
  input trk_state_t               st,
  input logic                     pilot,
  input sum_t                     prompt,
  input logic        [ MAG_W-1:0] mag_prompt,
  input logic signed [ ANG_W-1:0] err_freq,
  input logic signed [ ANG_W+1:0] d_main,
  input logic        [ECNT_W-1:0] n_in,
  input logic        [RATE_W-1:0] code_rate,
  input logic signed [PROD_W-1:0] cn0_prod,
  input logic                     side_fire,
  input logic                     side_main,  // main peak confirmed, or no joint pilot update

  // RESULTS
  output trk_state_t         st_lock,         // st with the window sums of this update
  output logic               plock,
  output logic               flock,
  output logic               clock,
  output logic               locked,
  output logic               missed,
  output logic               cn0_strong,
  output logic signed [19:0] cn0_x,
  output logic               lock_rpt_set,
  output logic        [ 2:0] lock_rpt_kind,
  output logic        [31:0] lock_rpt_value,
  output logic               cn0_rpt_set,
  output logic        [ 2:0] cn0_rpt_kind,
  output logic        [31:0] cn0_rpt_value
);

  localparam int unsigned CN0_CONST = 5795;
  localparam logic [15:0] CN0_FLL = 16'd10240;  // 40 dB-Hz
  localparam int unsigned A_LOW_W = ASUM_W / 2;
  localparam int unsigned M_LOW_W = MAG_W / 2;
  localparam int unsigned M_HIGH_W = MAG_W - M_LOW_W;
  localparam int unsigned I_LOW_W = ISUM_W / 2;
  localparam int unsigned NUM_LOGS = 5;

  logic [ASUM_W-1:0] a_final;
  logic [ASUM_W-1:0] d_final;
  logic [2:0] log_idx;
  logic [15:0] log_val[NUM_LOGS];
  logic [15:0] cn0;
  logic [SUM_W-1:0] prompt_i;
  logic [SUM_W-1:0] prompt_q;
  logic signed [SUM_W+1:0] i_term;  // in-phase prompt, or abs(I) - abs(Q) in the Costas stage
  logic signed [ISUM_W-1:0] i_final;
  logic freq_ok;
  logic code_ok;

  logic [ASUM_W-1:0] a_next;
  logic [ASUM_W-1:0] d_next;
  logic signed [ISUM_W-1:0] i_next;
  logic [ISUM_W-1:0] i_wide;
  logic [I_LOW_W:0] i_low_q;
  logic [LSUM_W-1:0] fe_next;
  logic [LSUM_W-1:0] ce_next;
  logic [LSUM_W-1:0] fe_add;
  logic [LSUM_W-1:0] ce_add;
  logic [LSUM_W-1:0] fe_sum_q;
  logic [LSUM_W-1:0] ce_sum_q;
  logic [A_LOW_W:0] d_low_q;
  logic [MAG_W-1:0] mag_step;  // magnitude change added to the d sum
  logic [MAG_W-1:0] mag_change;
  logic [MAG_W-1:0] mag_change_q;
  logic [A_LOW_W:0] a_low_q;
  logic [M_LOW_W:0] rise_low_q;  // lower halves of mag_prompt - mag_prev and the reverse
  logic [M_LOW_W:0] fall_low_q;
  logic [M_HIGH_W:0] rise_high;
  logic [M_HIGH_W-1:0] fall_high;
  logic [MAG_W-1:0] prompt_inverted;
  logic [MAG_W-1:0] prev_inverted;
  logic signed [16:0] phase_margin;
  logic plock_now;
  logic lock_now;
  logic [63:0] log_in;
  logic [63:0] log_in_q;
  logic [2:0] log_slot;

  // WINDOW SUMS AND DETECTORS
  always_comb begin
    prompt_inverted = ~mag_prompt;
    prev_inverted = ~st.mag_prev;
    rise_high = (M_HIGH_W + 1)'(mag_prompt[MAG_W-1:M_LOW_W]) +
        (M_HIGH_W + 1)'(prev_inverted[MAG_W-1:M_LOW_W]) + (M_HIGH_W + 1)'(rise_low_q[M_LOW_W]);
    fall_high = st.mag_prev[MAG_W-1:M_LOW_W] + prompt_inverted[MAG_W-1:M_LOW_W] +
        M_HIGH_W'(fall_low_q[M_LOW_W]);
    mag_change = rise_high[M_HIGH_W] ? {rise_high[M_HIGH_W-1:0], rise_low_q[M_LOW_W-1:0]} :
        {fall_high[M_HIGH_W-1:0], fall_low_q[M_LOW_W-1:0]};
    a_next = {
      st.a_sum[ASUM_W-1:A_LOW_W] + (ASUM_W - A_LOW_W)'(mag_prompt[MAG_W-1:A_LOW_W]) +
          (ASUM_W - A_LOW_W)'(a_low_q[A_LOW_W]),
      a_low_q[A_LOW_W-1:0]
    };
    mag_step = st.prev_valid ? mag_change_q : '0;
    d_next = {
      st.d_sum[ASUM_W-1:A_LOW_W] + (ASUM_W - A_LOW_W)'(mag_step[MAG_W-1:A_LOW_W]) +
          (ASUM_W - A_LOW_W)'(d_low_q[A_LOW_W]),
      d_low_q[A_LOW_W-1:0]
    };
    i_wide = ISUM_W'(i_term);
    i_next = {
      st.i_sum[ISUM_W-1:I_LOW_W] + i_wide[ISUM_W-1:I_LOW_W] + (ISUM_W - I_LOW_W)'(i_low_q[I_LOW_W]),
      i_low_q[I_LOW_W-1:0]
    };
    fe_add = st.fe_sum + ((err_freq < 0) ? -LSUM_W'(err_freq) : LSUM_W'(err_freq));
    ce_add = st.ce_sum + ((d_main < 0) ? -LSUM_W'(d_main) : LSUM_W'(d_main));
    fe_next = fe_sum_q;
    ce_next = ce_sum_q;

    st_lock = st;
    st_lock.mag_prev = mag_prompt;
    if (win_close) begin
      st_lock.a_sum  = '0;
      st_lock.d_sum  = '0;
      st_lock.i_sum  = '0;
      st_lock.fe_sum = '0;
      st_lock.ce_sum = '0;
    end else begin
      st_lock.a_sum  = a_next;
      st_lock.d_sum  = d_next;
      st_lock.i_sum  = i_next;
      st_lock.fe_sum = fe_next;
      st_lock.ce_sum = ce_next;
    end

    case (log_idx)
      3'd0:    log_in = 64'(a_final);
      3'd1:    log_in = 64'(d_final);
      3'd2:    log_in = 64'(n_in);
      3'd3:    log_in = 64'(code_rate);
      default: log_in = (i_final > 0) ? 64'(i_final) : '0;
    endcase
  end

  // DETECTORS
  // The phase detector compares the in-phase prompt sum with the magnitude sum in the log domain,
  // so that it needs no multiplier. A side peak found in the same window holds lock off, and lock
  // is only taken once the side-peak monitor has confirmed the main peak.
  assign phase_margin = 17'(log_val[0]) - 17'(log_val[4]);
  assign lock_now     = plock_now && code_ok && !side_fire && (st.locked || side_main);
  assign cn0_strong   = cn0 >= CN0_FLL;

  assign log_done      = log_idx == 3'(NUM_LOGS + 1);
  assign log_slot      = log_idx - 3'd1;
  assign lock_rpt_set  = report_step && (lock_now != st.locked);
  assign cn0_rpt_set   = report_step;
  assign cn0_rpt_kind  = RPT_CN0;
  assign cn0_rpt_value = {16'd0, cn0};
  assign plock         = plock_now;
  assign flock         = plock_now || freq_ok || (!st.missed && !cn0_strong);
  assign missed        = !plock_now && !freq_ok;
  assign clock         = code_ok;
  assign locked        = lock_now;

  // WINDOW CLOSE, LOGARITHMS AND ESTIMATE
  // The window sums, the magnitude change and the lower halves of the wide sums are taken from
  // registers, because the magnitudes, the errors and the state are settled for many cycles before
  // the window step, and the sums and the detectors behind them do not fit in one cycle.
  always_ff @(posedge clk) begin
    mag_change_q <= mag_change;
    rise_low_q   <= (M_LOW_W + 1)'(mag_prompt[M_LOW_W-1:0]) +
        (M_LOW_W + 1)'(prev_inverted[M_LOW_W-1:0]) + (M_LOW_W + 1)'(1);
    fall_low_q   <= (M_LOW_W + 1)'(st.mag_prev[M_LOW_W-1:0]) +
        (M_LOW_W + 1)'(prompt_inverted[M_LOW_W-1:0]) + (M_LOW_W + 1)'(1);
    a_low_q <= (A_LOW_W + 1)'(st.a_sum[A_LOW_W-1:0]) + (A_LOW_W + 1)'(mag_prompt[A_LOW_W-1:0]);
    d_low_q <= (A_LOW_W + 1)'(st.d_sum[A_LOW_W-1:0]) + (A_LOW_W + 1)'(mag_step[A_LOW_W-1:0]);
    i_low_q  <= (I_LOW_W + 1)'(st.i_sum[I_LOW_W-1:0]) + (I_LOW_W + 1)'(i_wide[I_LOW_W-1:0]);
    fe_sum_q <= fe_add;
    ce_sum_q <= ce_add;
    if (prompt_step) begin
      prompt_i <= (pilot || !prompt.i[SUM_W-1]) ? prompt.i : -prompt.i;
      prompt_q <= (pilot || !prompt.q[SUM_W-1]) ? prompt.q : -prompt.q;
    end

    if (term_step) begin
      if (pilot) begin
        i_term <= (SUM_W + 2)'($signed(prompt_i));
      end else begin
        i_term <= $signed({2'b00, prompt_i}) - $signed({2'b00, prompt_q});
      end
    end

    if (window_step) begin
      a_final <= a_next;
      d_final <= d_next;
      i_final <= i_next;
      freq_ok <= (fe_next >> coef.wl) <= LSUM_W'(coef.fth);
      code_ok <= (ce_next >> coef.wl) <= LSUM_W'(coef.cth);
      log_idx <= '0;
    end

    // Each logarithm is taken of an input registered in the step before, because the input
    // choice and the logarithm do not fit in one cycle, so the estimate follows one step later.
    if (log_step) begin
      log_idx  <= log_idx + 1'b1;
      log_in_q <= log_in;
      if (log_idx == 3'(NUM_LOGS + 1)) begin
        cn0_x <= 20'sd2 * (20'(log_val[0]) - 20'(log_val[1])) + 20'(CN0_CONST) -
                 20'(log_val[2]) - 20'(log_val[3]) + 20'sd8192;
      end else if (log_idx != 3'd0) begin
        log_val[log_slot] <= log2_q88(log_in_q);
      end
    end

    if (cn0_step) begin
      plock_now <= ((i_final > 0) && (phase_margin <= $signed(17'(coef.pth)))) || (coef.pth == '1);
      if (cn0_prod < 0) begin
        cn0 <= '0;
      end else if ((cn0_prod >>> 14) > PROD_W'(16'hFFFF)) begin
        cn0 <= 16'hFFFF;
      end else begin
        cn0 <= 16'(cn0_prod >>> 14);
      end
    end

    if (report_step) begin
      lock_rpt_kind  <= lock_now ? RPT_LOCK : RPT_LOSS;
      lock_rpt_value <= {28'd0, side_fire, code_ok, flock, plock_now};
    end
  end

endmodule
