// Loop filter sums, saturation and the rounded carrier frequency and code rate of the update.
module lao_trk_filt
  import lao_pkg::*;
  import lao_trk_pkg::*;
(
  input logic clk,
  input logic [7:0] step,  // one-hot, filter steps 1 to 8

  // Only the filter states, the bases and flock are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input trk_state_t st,
  input logic signed [PROD_W-1:0] prod[12],
  /* verilator lint_on UNUSEDSIGNAL */

  output logic signed [FILT_W-1:0] w3_new,
  output logic signed [FILT_W-1:0] w2_new,
  output logic signed [FILT_W-1:0] v2_new,
  output logic signed [CARR_W-1:0] carr_new,
  output logic signed [CARR_W-1:0] carr_delta,
  output logic [RATE_W-1:0] rate_new
);

  logic signed [FILT_W+3:0] w3_sum_q;
  logic signed [FILT_W+3:0] v2_sum_q;
  logic signed [FILT_W+3:0] w2_part;
  logic signed [FILT_W+3:0] w2_fll_q;
  logic signed [FILT_W+3:0] rate_base_part;
  logic signed [FILT_W+3:0] w2_sum_q;
  logic signed [FILT_W+3:0] carr_raw;
  logic signed [FILT_W+3:0] rate_part;
  logic signed [FILT_W+3:0] rate_sum_q;

  logic signed [FILT_W+3:0] w3_sum;
  logic signed [FILT_W+3:0] w2_sum;
  logic signed [FILT_W+3:0] v2_sum;
  logic signed [FILT_W+3:0] w2_fll_sum;
  logic signed [FILT_W+3:0] w2_loop_sum;
  logic signed [FILT_W+3:0] rate_v2_sum;
  logic signed [FILT_W+3:0] carr_sum;
  logic signed [FILT_W+3:0] carr_round;
  logic signed [FILT_W+3:0] rate_sum;
  logic signed [FILT_W+3:0] rate_round;
  logic signed [CARR_W:0] delta_wide;
  logic signed [PROD_W-17:0] fll_term;
  logic signed [PROD_W-17:0] fll_term_q;

  // WIDE SUMS
  lao_trk_add #(
    .WIDTH(FILT_W + 4)
  ) u_add_w3 (
    .a  ((FILT_W + 4)'(st.w3)),
    .b  ((FILT_W + 4)'(prod[2] >>> 16)),
    .sum(w3_sum)
  );

  lao_trk_add #(
    .WIDTH(FILT_W + 4)
  ) u_add_v2 (
    .a  ((FILT_W + 4)'(st.v2)),
    .b  ((FILT_W + 4)'(prod[6] >>> 24)),
    .sum(v2_sum)
  );

  lao_trk_add #(
    .WIDTH(FILT_W + 4)
  ) u_add_w2 (
    .a  ((FILT_W + 4)'(st.w2)),
    .b  ((FILT_W + 4)'(prod[3] >>> 24)),
    .sum(w2_sum)
  );

  lao_trk_add #(
    .WIDTH(FILT_W + 4)
  ) u_add_fll (
    .a  (w2_part),
    .b  ((FILT_W + 4)'(fll_term_q)),
    .sum(w2_fll_sum)
  );

  lao_trk_add #(
    .WIDTH(FILT_W + 4)
  ) u_add_loop (
    .a  (w2_fll_q),
    .b  ((FILT_W + 4)'(w3_new >>> 16)),
    .sum(w2_loop_sum)
  );

  lao_trk_add #(
    .WIDTH(FILT_W + 4)
  ) u_add_rate (
    .a  (rate_base_part),
    .b  ((FILT_W + 4)'(v2_new)),
    .sum(rate_v2_sum)
  );

  // ROUNDING AND LIMITS
  always_comb begin
    // The FLL term is selected with an if because a ?: with an unsigned zero would turn the shift
    // of the signed product into a logical one.
    if (st.flock) begin
      fll_term = '0;
    end else begin
      fll_term = (PROD_W - 16)'(prod[5] >>> 16);
    end
    carr_sum   = (FILT_W + 4)'(sat40(carr_raw)) + 44'sd128;
    carr_round = carr_sum >>> 8;
    delta_wide = (CARR_W + 1)'(carr_new) - (CARR_W + 1)'(st.carr_base);
    if (delta_wide > 33'sh0_7FFF_FFFF) begin
      carr_delta = 32'sh7FFF_FFFF;
    end else if (delta_wide < -33'sh0_8000_0000) begin
      carr_delta = 32'sh8000_0000;
    end else begin
      carr_delta = CARR_W'(delta_wide);
    end
    rate_sum   = ((FILT_W + 4)'({1'b0, st.rate_base}) <<< 8) + (FILT_W + 4)'(prod[7] >>> 16) +
                 44'sd128;
    rate_round = rate_sum_q >>> 8;
  end

  // CODE AID SUM
  logic signed [FILT_W+3:0] rate_aid_sum;

  lao_trk_add #(
    .WIDTH(FILT_W + 4)
  ) u_add_aid (
    .a  (rate_part),
    .b  ((FILT_W + 4)'(prod[8] >>> 14)),
    .sum(rate_aid_sum)
  );

  // FILTER STEPS
  // Every filter add is registered before its saturation, because both do not fit in one cycle.
  always_ff @(posedge clk) begin
    case (1'b1)
      step[0]: begin
        w3_sum_q   <= w3_sum;
        v2_sum_q   <= v2_sum;
        w2_part    <= w2_sum;
        fll_term_q <= fll_term;
      end

      step[1]: begin
        w3_new         <= sat40(w3_sum_q);
        v2_new         <= sat40(v2_sum_q);
        w2_fll_q       <= w2_fll_sum;
        rate_base_part <= rate_sum;
      end

      step[2]: begin
        w2_sum_q  <= w2_loop_sum;
        rate_part <= rate_v2_sum;
      end

      step[3]: w2_new <= sat40(w2_sum_q);

      step[4]: carr_raw <= (FILT_W + 4)'(w2_new) + (FILT_W + 4)'(prod[4] >>> 16);

      step[5]: begin
        if (carr_round > 44'sh0_7FFF_FFFF) begin
          carr_new <= 32'sh7FFF_FFFF;
        end else if (carr_round < -44'sh0_8000_0000) begin
          carr_new <= -32'sh8000_0000;
        end else begin
          carr_new <= CARR_W'(carr_round);
        end
      end

      step[6]: rate_sum_q <= rate_aid_sum;

      step[7]: begin
        if (rate_round < 0) begin
          rate_new <= '0;
        end else if (rate_round > 44'sh0_FFFF_FFFF) begin
          rate_new <= '1;
        end else begin
          rate_new <= RATE_W'(rate_round);
        end
      end

      default: ;
    endcase
  end

endmodule
