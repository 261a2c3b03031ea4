// Early and late tap magnitudes of the code discriminators, normalised into divider operands.
module lao_trk_disc
  import lao_pkg::*;
  import lao_trk_pkg::*;
(
  input logic clk,
  input logic [3:0] step,  // one-hot: select, sum, normalise, ratio

  input logic [MAG_W-1:0] mag[7],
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

  localparam int unsigned NORM_W = 24;  // tap magnitudes after normalisation

  logic [MAG_W:0] early_main;
  logic [MAG_W:0] late_main;
  logic [MAG_W:0] early_side;
  logic [MAG_W:0] late_side;
  logic [MAG_W:0] early_main_q;
  logic [MAG_W:0] late_main_q;
  logic [MAG_W:0] early_side_q;
  logic [MAG_W:0] late_side_q;
  logic [MAG_W:0] sum_main;
  logic [MAG_W:0] sum_side;
  logic [MAG_W:0] sum_main_q;
  logic [MAG_W:0] sum_side_q;
  logic [5:0] shift_main;
  logic [5:0] shift_side;
  logic main_zero;
  logic side_zero;
  logic [NORM_W-1:0] early_main_norm;
  logic [NORM_W-1:0] late_main_norm;
  logic [NORM_W-1:0] early_side_norm;
  logic [NORM_W-1:0] late_side_norm;
  logic signed [NORM_W:0] diff_main;
  logic signed [NORM_W:0] diff_side;

  // TAP SELECTION
  always_comb begin
    if (pilot && joint) begin
      early_main = (MAG_W + 1)'(mag[1]);
      late_main  = (MAG_W + 1)'(mag[2]);
      half_main  = off_fb;
    end else if (mode_b) begin
      early_main = (MAG_W + 1)'(mag[4]);
      late_main  = (MAG_W + 1)'(mag[6]);
      half_main  = off_sb;
    end else if (joint) begin
      early_main = early_side;
      late_main  = late_side;
      half_main  = off_sb;
    end else begin
      early_main = (MAG_W + 1)'(mag[3]);
      late_main  = (MAG_W + 1)'(mag[5]);
      half_main  = off_sb;
    end
    shift_main = (bitlen(sum_main_q) > 6'd24) ? bitlen(sum_main_q) - 6'd24 : 6'd0;
    shift_side = (bitlen(sum_side_q) > 6'd24) ? bitlen(sum_side_q) - 6'd24 : 6'd0;
    diff_main  = (NORM_W + 1)'(early_main_norm) - (NORM_W + 1)'(late_main_norm);
    diff_side  = (NORM_W + 1)'(early_side_norm) - (NORM_W + 1)'(late_side_norm);
  end

  // WIDE SUMS
  lao_trk_add #(
    .WIDTH(MAG_W + 1)
  ) u_add_early (
    .a  ((MAG_W + 1)'(mag[3])),
    .b  ((MAG_W + 1)'(mag[4])),
    .sum(early_side)
  );

  lao_trk_add #(
    .WIDTH(MAG_W + 1)
  ) u_add_late (
    .a  ((MAG_W + 1)'(mag[5])),
    .b  ((MAG_W + 1)'(mag[6])),
    .sum(late_side)
  );

  lao_trk_add #(
    .WIDTH(MAG_W + 1)
  ) u_add_main (
    .a  (early_main_q),
    .b  (late_main_q),
    .sum(sum_main)
  );

  lao_trk_add #(
    .WIDTH(MAG_W + 1)
  ) u_add_side (
    .a  (early_side_q),
    .b  (late_side_q),
    .sum(sum_side)
  );

  // STEPS
  always_ff @(posedge clk) begin
    case (1'b1)
      step[0]: begin
        early_main_q <= early_main;
        late_main_q  <= late_main;
        early_side_q <= early_side;
        late_side_q  <= late_side;
      end

      step[1]: begin
        sum_main_q <= sum_main;
        sum_side_q <= sum_side;
      end

      // The shift leaves the sum of both taps below 2^24, so each shifted tap fits in NORM_W bits.
      step[2]: begin
        main_zero       <= sum_main_q == '0;
        side_zero       <= sum_side_q == '0;
        early_main_norm <= NORM_W'(early_main_q >> shift_main);
        late_main_norm  <= NORM_W'(late_main_q >> shift_main);
        early_side_norm <= NORM_W'(early_side_q >> shift_side);
        late_side_norm  <= NORM_W'(late_side_q >> shift_side);
      end

      step[3]: begin
        if (main_zero) begin
          num_main <= '0;
          den_main <= DIVX_W'(1);
        end else begin
          num_main <= DIVY_W'(diff_main) <<< 16;
          den_main <= DIVX_W'(early_main_norm) + DIVX_W'(late_main_norm);
        end
        if (side_zero) begin
          num_side <= '0;
          den_side <= DIVX_W'(1);
        end else begin
          num_side <= DIVY_W'(diff_side) <<< 16;
          den_side <= DIVX_W'(early_side_norm) + DIVX_W'(late_side_norm);
        end
      end

      default: ;
    endcase
  end

endmodule
