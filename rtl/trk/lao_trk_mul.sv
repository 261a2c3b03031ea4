// Pipelined signed by unsigned multiplier shared by the loop filters.
module lao_trk_mul
  import lao_pkg::*;
  import lao_trk_pkg::*;
#(
  parameter int unsigned ID_W = 4
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     in_valid,
  input  logic        [  ID_W-1:0] in_tag,
  input  logic signed [MULA_W-1:0] in_a,
  input  logic        [MULB_W-1:0] in_b,
  output logic                     out_valid,
  output logic        [  ID_W-1:0] out_tag,
  output logic signed [PROD_W-1:0] out_p
);

  // The magnitude bits of operand a are split into three digits whose unsigned products are summed
  // over two more stages, and the sign bit takes b away at bit 32, because the full product does not
  // fit in one cycle.
  localparam int unsigned DIGIT_W = 11;
  localparam int unsigned DIGIT_P_W = DIGIT_W + MULB_W;
  localparam int unsigned TOP_W = MULA_W - 1 - 2 * DIGIT_W;  // upper digit, below the sign
  localparam int unsigned LOW_SUM_W = DIGIT_W + DIGIT_P_W;

  logic                           valid_q    [4];
  logic        [        ID_W-1:0] tag_q      [4];
  logic signed [      MULA_W-1:0] a_q;
  logic        [      MULB_W-1:0] b_q;
  logic        [   DIGIT_P_W-1:0] p_digit_q  [2];
  logic        [TOP_W+MULB_W-1:0] p_top_q;
  logic        [      MULB_W-1:0] b_sign_q;
  logic        [   LOW_SUM_W-1:0] low_sum_q;
  logic signed [  TOP_W+MULB_W:0] high_sum_q;
  logic signed [      PROD_W-1:0] p_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
      valid_q[1] <= 1'b0;
      valid_q[2] <= 1'b0;
      valid_q[3] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
      valid_q[1] <= valid_q[0];
      valid_q[2] <= valid_q[1];
      valid_q[3] <= valid_q[2];
    end
  end

  // OPERANDS, DIGIT PRODUCTS, PARTIAL SUMS, THEN PRODUCT
  always_ff @(posedge clk) begin
    tag_q[0]     <= in_tag;
    a_q          <= in_a;
    b_q          <= in_b;
    tag_q[1]     <= tag_q[0];
    p_digit_q[0] <= DIGIT_P_W'(a_q[DIGIT_W-1:0]) * DIGIT_P_W'(b_q);
    p_digit_q[1] <= DIGIT_P_W'(a_q[2*DIGIT_W-1:DIGIT_W]) * DIGIT_P_W'(b_q);
    p_top_q      <= (TOP_W + MULB_W)'(a_q[MULA_W-2:2*DIGIT_W]) * (TOP_W + MULB_W)'(b_q);
    b_sign_q     <= a_q[MULA_W-1] ? b_q : '0;
    tag_q[2]     <= tag_q[1];
    low_sum_q    <= LOW_SUM_W'(p_digit_q[0]) + (LOW_SUM_W'(p_digit_q[1]) << DIGIT_W);
    high_sum_q   <= (TOP_W + MULB_W + 1)'(p_top_q) - ((TOP_W + MULB_W + 1)'(b_sign_q) << TOP_W);
    tag_q[3]     <= tag_q[2];
    p_q          <= PROD_W'(low_sum_q) + (PROD_W'(high_sum_q) << (2 * DIGIT_W));
  end

  assign out_valid = valid_q[3];
  assign out_tag   = tag_q[3];
  assign out_p     = p_q;

endmodule
