// Code discriminator taking magnitudes of MAG_W - 1 bits, the range that the loop CORDIC gives.
module lao_trk_disc_bounded
  import lao_pkg::*;
  import lao_trk_pkg::*;
#(
    parameter int unsigned BOUND_W = MAG_W - 1
) (
    input logic clk,
    input logic [3:0] step,

    input logic [BOUND_W-1:0] mag[7],
    input logic pilot,
    input logic joint,
    input logic mode_b,
    input logic [OFF_W-1:0] off_fb,
    input logic [OFF_W-1:0] off_sb,

    output logic [OFF_W-1:0] half_main,
    output logic signed [DIVY_W-1:0] num_main,
    output logic [DIVX_W-1:0] den_main,
    output logic signed [DIVY_W-1:0] num_side,
    output logic [DIVX_W-1:0] den_side
);

  logic [MAG_W-1:0] mag_wide[7];

  for (genvar k = 0; k < 7; k++) begin : g_mag
    assign mag_wide[k] = MAG_W'(mag[k]);
  end

  lao_trk_disc u_disc (
      .clk      (clk),
      .step     (step),
      .mag      (mag_wide),
      .pilot    (pilot),
      .joint    (joint),
      .mode_b   (mode_b),
      .off_fb   (off_fb),
      .off_sb   (off_sb),
      .half_main(half_main),
      .num_main (num_main),
      .den_main (den_main),
      .num_side (num_side),
      .den_side (den_side)
  );

endmodule
