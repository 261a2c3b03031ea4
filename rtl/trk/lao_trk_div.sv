// Pipelined linear vectoring divider, one restoring quotient bit per stage.
module lao_trk_div
  import lao_pkg::*;
  import lao_trk_pkg::*;
#(
  parameter int unsigned ID_W = 3
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     in_valid,
  input  logic        [  ID_W-1:0] in_tag,
  input  logic signed [DIVY_W-1:0] in_y,
  input  logic        [DIVX_W-1:0] in_x,
  output logic                     out_valid,
  output logic        [  ID_W-1:0] out_tag,
  output logic signed [   QUO_W:0] out_q
);

  // The remainder is kept wide enough to compare against the divisor at its largest shift.
  localparam int unsigned REM_W = DIVX_W + QUO_W;

  logic              valid[QUO_W+1];
  logic [  ID_W-1:0] tag  [QUO_W+1];
  logic              neg  [QUO_W+1];
  logic              sat  [QUO_W];  // quotient over QUO_W bits, every bit is taken
  logic [ REM_W-1:0] rem  [QUO_W+1];
  logic [DIVX_W-1:0] dvs  [QUO_W+1];
  logic [ QUO_W-1:0] quo  [QUO_W+1];

  // OPERAND REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid[0] <= 1'b0;
    end else begin
      valid[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= in_tag;
    neg[0] <= in_y < 0;
    rem[0] <= (in_y < 0) ? -REM_W'(in_y) : REM_W'(in_y);
    dvs[0] <= in_x;
    quo[0] <= '0;
  end

  // A dividend of at least the divisor times 2^QUO_W takes every bit. Otherwise the remainder
  // before the stage of shift k stays below the divisor times 2^(k+1), so each stage compares and
  // subtracts only the divisor's width and the one bit above it.
  assign sat[0] = (rem[0] >> QUO_W) >= REM_W'(dvs[0]);

  // QUOTIENT BITS, MOST SIGNIFICANT FIRST
  for (genvar s = 0; s < QUO_W; s++) begin : g_stage
    localparam int unsigned SHIFT = QUO_W - 1 - s;
    localparam int unsigned TOP = SHIFT + DIVX_W;

    logic [DIVX_W-1:0] window;
    logic [DIVX_W-1:0] window_diff;
    logic              borrow, take;  // take from the subtract's borrow, no separate compare

    assign window                = rem[s][SHIFT+:DIVX_W];
    assign {borrow, window_diff} = {1'b0, window} - {1'b0, dvs[s]};
    assign take                  = sat[s] || rem[s][TOP] || !borrow;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[s+1] <= 1'b0;
      end else begin
        valid[s+1] <= valid[s];
      end
    end

    always_ff @(posedge clk) begin
      tag[s+1] <= tag[s];
      neg[s+1] <= neg[s];
      dvs[s+1] <= dvs[s];
      rem[s+1] <= rem[s];
      if (take) begin
        rem[s+1][TOP]           <= 1'b0;
        rem[s+1][SHIFT+:DIVX_W] <= window_diff;
      end
      quo[s+1] <= {quo[s][QUO_W-2:0], take};
    end

    if (s > 0) begin : g_sat
      always_ff @(posedge clk) sat[s] <= sat[s-1];
    end
  end

  assign out_valid = valid[QUO_W];
  assign out_tag   = tag[QUO_W];
  assign out_q     = neg[QUO_W] ? -(QUO_W + 1)'(quo[QUO_W]) : (QUO_W + 1)'(quo[QUO_W]);

endmodule
