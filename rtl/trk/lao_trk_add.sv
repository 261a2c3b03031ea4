// Carry-select adder for the wide sums of the loop datapath.
module lao_trk_add #(
  parameter int unsigned WIDTH = 44
) (
  input  logic [WIDTH-1:0] a,
  input  logic [WIDTH-1:0] b,
  output logic [WIDTH-1:0] sum
);

  // Both upper sums are formed while the carry of the lower half ripples, because a full-width
  // carry chain does not fit in one cycle.
  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [LOW_W:0] low;
  logic [HIGH_W-1:0] high_carry_0;
  logic [HIGH_W-1:0] high_carry_1;

  assign low          = (LOW_W + 1)'(a[LOW_W-1:0]) + (LOW_W + 1)'(b[LOW_W-1:0]);
  assign high_carry_0 = a[WIDTH-1:LOW_W] + b[WIDTH-1:LOW_W];
  assign high_carry_1 = a[WIDTH-1:LOW_W] + b[WIDTH-1:LOW_W] + 1'b1;
  assign sum          = {low[LOW_W] ? high_carry_1 : high_carry_0, low[LOW_W-1:0]};

endmodule
