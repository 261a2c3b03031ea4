// Pipelined signed multiplier for the search arithmetic, six cycles from operands to product.
module lao_acq_mul #(
    parameter  int unsigned A_W = 35,
    parameter  int unsigned B_W = 29,
    localparam int unsigned P_W = A_W + B_W
) (
    input  logic                  clk,
    input  logic                  clear,      // reset, or drop every product in flight
    input  logic                  in_valid,
    input  logic signed [A_W-1:0] a,
    input  logic signed [B_W-1:0] b,
    output logic                  out_valid,
    output logic signed [P_W-1:0] product
);

  localparam int unsigned M_W = A_W + B_W - 2;  // magnitude product
  localparam int unsigned A_MAG_W = A_W - 1;
  localparam int unsigned B_MAG_W = B_W - 1;
  localparam int unsigned A_PIECE = (A_MAG_W + 2) / 3;
  localparam int unsigned B_PIECE = B_MAG_W / 2;
  localparam int unsigned B_TOP = B_MAG_W - B_PIECE;

  localparam int unsigned SPLIT_W = M_W / 2;  // low half of the final sum
  localparam int unsigned DEPTH = 6;

  logic [  DEPTH-1:0] valid_pipe;

  // OPERAND MAGNITUDES
  logic [A_MAG_W-1:0] a_mag;
  logic [B_MAG_W-1:0] b_mag;
  logic               negate_1;

  always_ff @(posedge clk) begin
    a_mag    <= A_MAG_W'(a[A_W-1] ? -a : a);
    b_mag    <= B_MAG_W'(b[B_W-1] ? -b : b);
    negate_1 <= a[A_W-1] ^ b[B_W-1];
  end

  // PARTIAL PRODUCTS
  // Three pieces of a times two pieces of b keep each multiply within the cycle.
  logic [      A_PIECE-1:0] a_piece  [3];
  logic [A_PIECE+B_TOP-1:0] prod_low [3];  // a piece x low piece of b
  logic [A_PIECE+B_TOP-1:0] prod_high[3];  // a piece x high piece of b
  logic                     negate_2;

  assign a_piece[0] = a_mag[A_PIECE-1:0];
  assign a_piece[1] = a_mag[2*A_PIECE-1:A_PIECE];
  assign a_piece[2] = A_PIECE'(a_mag[A_MAG_W-1:2*A_PIECE]);

  always_ff @(posedge clk) begin
    for (int k = 0; k < 3; k++) begin
      prod_low[k]  <= (A_PIECE + B_TOP)'(a_piece[k] * b_mag[B_PIECE-1:0]);
      prod_high[k] <= (A_PIECE + B_TOP)'(a_piece[k] * b_mag[B_MAG_W-1:B_PIECE]);
    end
    negate_2 <= negate_1;
  end

  // ROW SUMS
  logic [M_W-1:0] sum_low;
  logic [M_W-1:0] sum_high;
  logic           negate_3;

  always_ff @(posedge clk) begin
    sum_low  <= M_W'(prod_low[0]) + (M_W'(prod_low[1]) << A_PIECE) +
                (M_W'(prod_low[2]) << (2 * A_PIECE));
    sum_high <= M_W'(prod_high[0]) + (M_W'(prod_high[1]) << A_PIECE) +
                (M_W'(prod_high[2]) << (2 * A_PIECE));
    negate_3 <= negate_2;
  end

  // FINAL SUM, LOW HALF FIRST
  logic [        M_W-1:0] sum_shifted;
  logic [      SPLIT_W:0] magnitude_low;
  logic [M_W-SPLIT_W-1:0] upper_low;
  logic [M_W-SPLIT_W-1:0] upper_high;
  logic [        M_W-1:0] magnitude;
  logic                   negate_4;
  logic                   negate_5;

  assign sum_shifted = sum_high << B_PIECE;

  always_ff @(posedge clk) begin
    magnitude_low <= (SPLIT_W + 1)'(sum_low[SPLIT_W-1:0]) + (SPLIT_W + 1)'(sum_shifted[SPLIT_W-1:0]);
    upper_low <= sum_low[M_W-1:SPLIT_W];
    upper_high <= sum_shifted[M_W-1:SPLIT_W];
    negate_4 <= negate_3;
  end

  // SIGN
  always_ff @(posedge clk) begin
    magnitude[SPLIT_W-1:0] <= magnitude_low[SPLIT_W-1:0];
    magnitude[M_W-1:SPLIT_W] <= upper_low + upper_high + (M_W - SPLIT_W)'(magnitude_low[SPLIT_W]);
    negate_5 <= negate_4;
    product <= negate_5 ? -P_W'(magnitude) : P_W'(magnitude);
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[DEPTH-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[DEPTH-1];

endmodule
