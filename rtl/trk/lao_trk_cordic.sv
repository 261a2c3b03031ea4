// Pipelined circular vectoring CORDIC giving the angle and scaled magnitude of a tap sum.
module lao_trk_cordic
  import lao_pkg::*;
  import lao_trk_pkg::*;
#(
  parameter int unsigned ID_W = 3
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    in_valid,
  input  logic        [ ID_W-1:0] in_tag,
  input  sum_t                    in_vec,
  output logic                    out_valid,
  output logic        [ ID_W-1:0] out_tag,
  output logic signed [ANG_W-1:0] out_phi,
  output logic        [MAG_W-1:0] out_mag
);

  localparam int unsigned NUM_STAGES = CORDIC_STAGES;
  localparam logic [ANG_W-1:0] ATAN[NUM_STAGES] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };

  // Each micro-rotation takes two cycles, the low half of its adds and then the high half with the
  // carry, because one full-width add per cycle does not meet the clock.
  localparam int unsigned LOW_W = MAG_W / 2;
  localparam int unsigned HIGH_W = MAG_W - LOW_W;

  logic                     valid     [NUM_STAGES+1];
  logic        [  ID_W-1:0] tag       [NUM_STAGES+1];
  logic signed [ MAG_W-1:0] x         [NUM_STAGES+1];
  logic signed [ MAG_W-1:0] y         [NUM_STAGES+1];
  logic signed [ ANG_W-1:0] z         [NUM_STAGES+1];

  // low half done
  logic                     half_valid[  NUM_STAGES];
  logic        [  ID_W-1:0] half_tag  [  NUM_STAGES];
  logic        [ LOW_W-1:0] x_low     [  NUM_STAGES];
  logic        [ LOW_W-1:0] y_low     [  NUM_STAGES];
  logic                     x_carry   [  NUM_STAGES];
  logic                     y_carry   [  NUM_STAGES];
  logic        [HIGH_W-1:0] x_high_a  [  NUM_STAGES];
  logic        [HIGH_W-1:0] x_high_b  [  NUM_STAGES];
  logic        [HIGH_W-1:0] y_high_a  [  NUM_STAGES];
  logic        [HIGH_W-1:0] y_high_b  [  NUM_STAGES];
  logic signed [ ANG_W-1:0] half_z    [  NUM_STAGES];

  // HALF-CYCLE PRE-ROTATION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid[0] <= 1'b0;
    end else begin
      valid[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= in_tag;
    if (in_vec.i < 0) begin
      x[0] <= -MAG_W'(in_vec.i);
      y[0] <= -MAG_W'(in_vec.q);
      z[0] <= 16'sh8000;
    end else begin
      x[0] <= MAG_W'(in_vec.i);
      y[0] <= MAG_W'(in_vec.q);
      z[0] <= '0;
    end
  end

  // MICRO-ROTATIONS
  // With y >= 0 the step is x + (y >>> s), y - (x >>> s), else x - (y >>> s), y + (x >>> s). A
  // subtraction adds the complement with a carry in of one.
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    logic             up;
    logic [MAG_W-1:0] x_add;
    logic [MAG_W-1:0] y_add;
    logic [  LOW_W:0] x_sum_low;
    logic [  LOW_W:0] y_sum_low;

    assign up = y[s] >= 0;
    assign x_add = up ? MAG_W'(y[s] >>> s) : ~MAG_W'(y[s] >>> s);
    assign y_add = up ? ~MAG_W'(x[s] >>> s) : MAG_W'(x[s] >>> s);
    assign x_sum_low = (LOW_W + 1)'(x[s][LOW_W-1:0]) + (LOW_W + 1)'(x_add[LOW_W-1:0]) +
                       (LOW_W + 1)'(!up);
    assign y_sum_low = (LOW_W + 1)'(y[s][LOW_W-1:0]) + (LOW_W + 1)'(y_add[LOW_W-1:0]) +
                       (LOW_W + 1)'(up);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        half_valid[s] <= 1'b0;
        valid[s+1]    <= 1'b0;
      end else begin
        half_valid[s] <= valid[s];
        valid[s+1]    <= half_valid[s];
      end
    end

    // low half
    always_ff @(posedge clk) begin
      half_tag[s] <= tag[s];
      x_low[s]    <= x_sum_low[LOW_W-1:0];
      y_low[s]    <= y_sum_low[LOW_W-1:0];
      x_carry[s]  <= x_sum_low[LOW_W];
      y_carry[s]  <= y_sum_low[LOW_W];
      x_high_a[s] <= x[s][MAG_W-1:LOW_W];
      x_high_b[s] <= x_add[MAG_W-1:LOW_W];
      y_high_a[s] <= y[s][MAG_W-1:LOW_W];
      y_high_b[s] <= y_add[MAG_W-1:LOW_W];
      half_z[s]   <= up ? z[s] + ATAN[s] : z[s] - ATAN[s];
    end

    // high half
    always_ff @(posedge clk) begin
      tag[s+1] <= half_tag[s];
      x[s+1]   <= {x_high_a[s] + x_high_b[s] + HIGH_W'(x_carry[s]), x_low[s]};
      y[s+1]   <= {y_high_a[s] + y_high_b[s] + HIGH_W'(y_carry[s]), y_low[s]};
      z[s+1]   <= half_z[s];
    end
  end

  assign out_valid = valid[NUM_STAGES];
  assign out_tag   = tag[NUM_STAGES];
  assign out_phi   = z[NUM_STAGES];
  assign out_mag   = x[NUM_STAGES];

endmodule
