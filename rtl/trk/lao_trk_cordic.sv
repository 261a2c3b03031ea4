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

  logic                    valid[NUM_STAGES+1];
  logic        [ ID_W-1:0] tag  [NUM_STAGES+1];
  logic signed [MAG_W-1:0] x    [NUM_STAGES+1];
  logic signed [MAG_W-1:0] y    [NUM_STAGES+1];
  logic signed [ANG_W-1:0] z    [NUM_STAGES+1];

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
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[s+1] <= 1'b0;
      end else begin
        valid[s+1] <= valid[s];
      end
    end

    always_ff @(posedge clk) begin
      tag[s+1] <= tag[s];
      if (y[s] >= 0) begin
        x[s+1] <= x[s] + (y[s] >>> s);
        y[s+1] <= y[s] - (x[s] >>> s);
        z[s+1] <= z[s] + ATAN[s];
      end else begin
        x[s+1] <= x[s] - (y[s] >>> s);
        y[s+1] <= y[s] + (x[s] >>> s);
        z[s+1] <= z[s] - ATAN[s];
      end
    end
  end

  assign out_valid = valid[NUM_STAGES];
  assign out_tag   = tag[NUM_STAGES];
  assign out_phi   = z[NUM_STAGES];
  assign out_mag   = x[NUM_STAGES];

endmodule
