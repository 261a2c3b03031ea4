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

  logic                     valid_q[2];
  logic        [  ID_W-1:0] tag_q  [2];
  logic signed [MULA_W-1:0] a_q;
  logic        [MULB_W-1:0] b_q;
  logic signed [PROD_W-1:0] p_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
      valid_q[1] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
      valid_q[1] <= valid_q[0];
    end
  end

  // OPERANDS, THEN PRODUCT
  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag;
    a_q      <= in_a;
    b_q      <= in_b;
    tag_q[1] <= tag_q[0];
    p_q      <= a_q * $signed({1'b0, b_q});
  end

  assign out_valid = valid_q[1];
  assign out_tag   = tag_q[1];
  assign out_p     = p_q;

endmodule
