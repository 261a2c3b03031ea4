// DC removal and 4-bit requantization of one sample component.
module lao_intake_dc
  import lao_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    valid,
  input  logic signed [ADC_W-1:0] x,
  input  logic        [      3:0] dc_shift,
  input  logic        [      2:0] rq_shift,
  output logic signed [SMP_W-1:0] q,
  output logic signed [     15:0] dc_est     // 1/256 LSB
);

  localparam int unsigned DC_W = 24;

  logic signed [DC_W-1:0] dc;
  logic signed [  DC_W:0] difference;
  logic signed [  DC_W:0] step;
  logic signed [  DC_W:0] dc_sum;
  logic signed [     7:0] offset;
  logic signed [     8:0] y;
  logic signed [     9:0] half;
  logic signed [     9:0] rounded;
  logic signed [     9:0] shifted;

  // ESTIMATE UPDATE
  // This add, shift and add closes on itself every cycle, because samples may arrive back to back.
  assign difference = {x[ADC_W-1], x, 16'b0} - {dc[DC_W-1], dc};
  assign step       = difference >>> dc_shift;
  assign dc_sum     = {dc[DC_W-1], dc} + step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc <= '0;
    end else if (valid) begin
      dc <= (dc_shift == '0) ? '0 : dc_sum[DC_W-1:0];
    end
  end

  assign dc_est  = dc[DC_W-1:8];

  // REMOVAL
  // The estimate left over from a nonzero shift is not subtracted once the shift is 0.
  assign offset  = (dc_shift == '0) ? '0 : dc[DC_W-1:16];
  assign y       = {x[ADC_W-1], x} - {offset[7], offset};

  // ROUND HALF UP AND SATURATE
  assign half    = 10'((10'd1 << rq_shift) >> 1);
  assign rounded = {y[8], y} + half;
  assign shifted = rounded >>> rq_shift;

  always_comb begin
    if (shifted < -10'sd8) begin
      q = -4'sd8;
    end else if (shifted > 10'sd7) begin
      q = 4'sd7;
    end else begin
      q = shifted[SMP_W-1:0];
    end
  end

endmodule
