// Lock detectors and C/N0 estimate of the loop datapath, with their window sums and reports.
module lao_trk_lock
  import lao_pkg::*;
  import lao_trk_pkg::*;
(
  input logic clk,

  // STEPS
  input  logic window_step,  // filter sums written, window sums advance
  input  logic log_step,
  input  logic cn0_step,
  input  logic report_step,
  input  logic win_close,
  output logic log_done,

  // OPERANDS
  // Only the lock thresholds and the window length are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input coef_t                    coef,
  /* verilator lint_on UNUSEDSIGNAL */
  input trk_state_t               st,
  input logic        [ MAG_W-1:0] mag_prompt,
  input logic signed [ ANG_W-1:0] err_phase,
  input logic signed [ ANG_W-1:0] err_freq,
  input logic signed [ ANG_W+1:0] d_main,
  input logic        [ECNT_W-1:0] n_in,
  input logic        [RATE_W-1:0] code_rate,
  input logic signed [PROD_W-1:0] cn0_prod,

  // RESULTS
  output trk_state_t         st_lock,         // st with the lock fields of this update
  output logic signed [19:0] cn0_x,
  output logic               lock_rpt_set,
  output logic        [ 2:0] lock_rpt_kind,
  output logic        [31:0] lock_rpt_value,
  output logic               cn0_rpt_set,
  output logic        [ 2:0] cn0_rpt_kind,
  output logic        [31:0] cn0_rpt_value
);

  localparam int unsigned CN0_CONST = 5795;
  localparam int unsigned A_LOW_W = ASUM_W / 2;
  localparam int unsigned M_LOW_W = MAG_W / 2;
  localparam int unsigned M_HIGH_W = MAG_W - M_LOW_W;

  logic [ASUM_W-1:0] a_final;
  logic [ASUM_W-1:0] d_final;
  logic [2:0] log_idx;
  logic [15:0] log_val[4];
  logic [15:0] cn0;

  logic signed [ANG_W:0] abs_phase;
  logic [ASUM_W-1:0] a_next;
  logic [ASUM_W-1:0] d_next;
  logic [LSUM_W-1:0] pe_next;
  logic [LSUM_W-1:0] fe_next;
  logic [LSUM_W-1:0] ce_next;
  logic [LSUM_W-1:0] pe_sum_q;
  logic [LSUM_W-1:0] pe_add;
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
  logic lock_now;
  logic plock_now;
  logic flock_now;
  logic clock_now;
  logic [63:0] log_in;
  logic [63:0] log_in_q;
  logic [1:0] log_slot;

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
    abs_phase = (err_phase < 0) ? -(ANG_W + 1)'(err_phase) : (ANG_W + 1)'(err_phase);
    pe_add = st.pe_sum + LSUM_W'(abs_phase);
    fe_add = st.fe_sum + ((err_freq < 0) ? -LSUM_W'(err_freq) : LSUM_W'(err_freq));
    ce_add = st.ce_sum + ((d_main < 0) ? -LSUM_W'(d_main) : LSUM_W'(d_main));
    pe_next = pe_sum_q;
    fe_next = fe_sum_q;
    ce_next = ce_sum_q;
    plock_now = (pe_next >> coef.wl) <= LSUM_W'(coef.pth);
    flock_now = (fe_next >> coef.wl) <= LSUM_W'(coef.fth);
    clock_now = (ce_next >> coef.wl) <= LSUM_W'(coef.cth);
    lock_now = plock_now && clock_now;

    st_lock = st;
    st_lock.mag_prev = mag_prompt;
    if (win_close) begin
      st_lock.a_sum  = '0;
      st_lock.d_sum  = '0;
      st_lock.pe_sum = '0;
      st_lock.fe_sum = '0;
      st_lock.ce_sum = '0;
      st_lock.plock  = plock_now;
      st_lock.flock  = flock_now;
      st_lock.clock  = clock_now;
      st_lock.locked = lock_now;
    end else begin
      st_lock.a_sum  = a_next;
      st_lock.d_sum  = d_next;
      st_lock.pe_sum = pe_next;
      st_lock.fe_sum = fe_next;
      st_lock.ce_sum = ce_next;
    end

    case (log_idx)
      3'd0:    log_in = 64'(a_final);
      3'd1:    log_in = 64'(d_final);
      3'd2:    log_in = 64'(n_in);
      default: log_in = 64'(code_rate);
    endcase
  end

  assign log_done      = log_idx == 3'd5;
  assign log_slot      = 2'(log_idx - 3'd1);
  assign lock_rpt_set  = window_step && win_close && (lock_now != st.locked);
  assign cn0_rpt_set   = report_step;
  assign cn0_rpt_kind  = RPT_CN0;
  assign cn0_rpt_value = {16'd0, cn0};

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
    pe_sum_q <= pe_add;
    fe_sum_q <= fe_add;
    ce_sum_q <= ce_add;
    if (window_step) begin
      a_final <= a_next;
      d_final <= d_next;
      log_idx <= '0;
      if (win_close) begin
        lock_rpt_kind  <= lock_now ? RPT_LOCK : RPT_LOSS;
        lock_rpt_value <= {29'd0, clock_now, flock_now, plock_now};
      end
    end

    // Each logarithm is taken of an input registered in the step before, because the input
    // choice and the logarithm do not fit in one cycle, so the estimate follows one step later.
    if (log_step) begin
      log_idx  <= log_idx + 1'b1;
      log_in_q <= log_in;
      if (log_idx == 3'd5) begin
        cn0_x <= 20'sd2 * (20'(log_val[0]) - 20'(log_val[1])) + 20'(CN0_CONST) -
                 20'(log_val[2]) - 20'(log_val[3]) + 20'sd8192;
      end else if (log_idx != 3'd0) begin
        log_val[log_slot] <= log2_q88(log_in_q);
      end
    end

    if (cn0_step) begin
      if (cn0_prod < 0) begin
        cn0 <= '0;
      end else if ((cn0_prod >>> 14) > PROD_W'(16'hFFFF)) begin
        cn0 <= 16'hFFFF;
      end else begin
        cn0 <= 16'(cn0_prod >>> 14);
      end
    end
  end

endmodule
