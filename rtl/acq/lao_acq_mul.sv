// Pipelined signed multiplier for the search arithmetic, five cycles from operands to product.
module lao_acq_mul #(
    parameter  int unsigned A_W = 35,
    parameter  int unsigned B_W = 29,
    localparam int unsigned P_W = A_W + B_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic signed [A_W-1:0] a,
    input  logic signed [B_W-1:0] b,
    output logic                  out_valid,
    output logic signed [P_W-1:0] product
);

  localparam int unsigned A_LO = A_W / 2;
  localparam int unsigned A_HI = A_W - 1 - A_LO;
  localparam int unsigned B_LO = B_W / 2;
  localparam int unsigned B_HI = B_W - 1 - B_LO;
  localparam int unsigned M_W = A_W + B_W - 2;  // magnitude product

  logic [    4:0] valid_pipe;

  // OPERAND MAGNITUDES
  logic [A_W-2:0] a_mag;
  logic [B_W-2:0] b_mag;
  logic           negate_1;

  always_ff @(posedge clk) begin
    a_mag    <= (A_W - 1)'(a[A_W-1] ? -a : a);
    b_mag    <= (B_W - 1)'(b[B_W-1] ? -b : b);
    negate_1 <= a[A_W-1] ^ b[B_W-1];
  end

  // PARTIAL PRODUCTS
  logic [A_LO+B_LO-1:0] prod_ll;
  logic [A_LO+B_HI-1:0] prod_lh;
  logic [A_HI+B_LO-1:0] prod_hl;
  logic [A_HI+B_HI-1:0] prod_hh;
  logic                 negate_2;

  always_ff @(posedge clk) begin
    prod_ll  <= a_mag[A_LO-1:0] * b_mag[B_LO-1:0];
    prod_lh  <= a_mag[A_LO-1:0] * b_mag[B_W-2:B_LO];
    prod_hl  <= a_mag[A_W-2:A_LO] * b_mag[B_LO-1:0];
    prod_hh  <= a_mag[A_W-2:A_LO] * b_mag[B_W-2:B_LO];
    negate_2 <= negate_1;
  end

  // COLUMN SUMS
  logic [M_W-1:0] sum_low;
  logic [M_W-1:0] sum_high;
  logic           negate_3;

  always_ff @(posedge clk) begin
    sum_low  <= M_W'(prod_ll) + (M_W'(prod_lh) << B_LO);
    sum_high <= (M_W'(prod_hl) << A_LO) + (M_W'(prod_hh) << (A_LO + B_LO));
    negate_3 <= negate_2;
  end

  // FINAL SUM AND SIGN
  logic [M_W-1:0] magnitude;
  logic           negate_4;

  always_ff @(posedge clk) begin
    magnitude <= sum_low + sum_high;
    negate_4  <= negate_3;
    product   <= negate_4 ? -P_W'(magnitude) : P_W'(magnitude);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[3:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[4];

endmodule
