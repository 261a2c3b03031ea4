// Assertions on the sample stream, the cascade flags and the zero of one notch stage.
module lao_ifm_notch_chk
  import lao_ifm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n_unit,  // the registered reset the stage's logic sees
    input logic                 up_valid,
    input tags_t                up_tags,
    input logic                 up_engaged,
    input logic                 up_reset_down,
    input logic                 down_valid,
    input tags_t                down_tags,
    input logic                 down_engaged,
    input logic                 down_reset_down,
    input logic                 frozen,
    input logic signed [ZW-1:0] z_re,
    input logic signed [ZW-1:0] z_im,
    input logic signed [ZW-1:0] seed_re,
    input logic signed [ZW-1:0] seed_im
);

  localparam logic [2*ZW:0] ONE = (2 * ZW + 1)'(64'd1 << (2 * ZF));
  localparam logic [2*ZW:0] ZLIM = (2 * ZW + 1)'((64'd1 << 36) - (64'd1 << 24));

  // CHECKER RESET
  // Nothing is checked before the stage's own reset has been seen, because its flops start from
  // any value.
  bit armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n_unit) armed <= 1'b1;
  end

  logic [2*ZW:0] z_mag;

  assign z_mag = (2 * ZW + 1)'((2 * ZW)'(z_re) * (2 * ZW)'(z_re))
               + (2 * ZW + 1)'((2 * ZW)'(z_im) * (2 * ZW)'(z_im));

  // ZERO
  a_zero_inside :
  assert property (@(posedge clk) !armed || z_mag < ONE)
  else $error("notch rule zero_inside: |z|^2 = %0d reaches 2^36 (z = %0d, %0d)", z_mag, z_re, z_im);

  // While frozen the zero moves only by the pull back from the limit, or by a seed or a reset that
  // came with the sample which updates it, five edges before the check.
  localparam int unsigned ZERO_UPDATE = 5;

  logic [ZERO_UPDATE-1:0] tagged_q;
  logic                   tagged_then;

  always_ff @(posedge clk) begin
    tagged_q <= {tagged_q[ZERO_UPDATE-2:0],
                 up_valid && (up_tags.command || up_tags.apply || up_reset_down)};
  end

  assign tagged_then = tagged_q[ZERO_UPDATE-1];

  a_zero_held_frozen :
  assert property (@(posedge clk) armed && $past(armed) && frozen && $past(frozen) &&
                   (z_re != $past(z_re) || z_im != $past(z_im)) |->
                   (tagged_then && z_re == '0 && z_im == '0) ||
                   (tagged_then && z_re == seed_re && z_im == seed_im) ||
                   ($past(z_mag) >= ZLIM && z_re == $past(z_re) - ($past(z_re) >>> 14) &&
                    z_im == $past(z_im) - ($past(z_im) >>> 14)))
  else $error("notch rule zero_held_frozen: z moved from %0d, %0d to %0d, %0d while frozen",
              $past(z_re), $past(z_im), z_re, z_im);

  // STREAM
  a_sample_spacing :
  assert property (@(posedge clk) armed && rst_n_unit && up_valid |=> !up_valid ##1 !up_valid)
  else $error("notch rule sample_spacing: samples closer than three cycles");

  a_one_out_per_in :
  assert property (@(posedge clk) armed && rst_n_unit && up_valid ##1 rst_n_unit [* LAT_NOTCH - 1]
                   |=> down_valid)
  else $error("notch rule one_out_per_in: no output %0d cycles after an input", LAT_NOTCH);

  a_no_out_without_in :
  assert property (@(posedge clk) armed && down_valid |->
                   $past(up_valid && rst_n_unit, LAT_NOTCH))
  else $error("notch rule no_out_without_in: output without an input %0d cycles before",
              LAT_NOTCH);

  a_tags_kept :
  assert property (@(posedge clk) armed && down_valid |-> down_tags == $past(up_tags, LAT_NOTCH))
  else $error("notch rule tags_kept: tags %b left for tags %b", down_tags, $past(
      up_tags, LAT_NOTCH
  ));

  // CASCADE
  a_engaged_prefix :
  assert property (@(posedge clk) armed && down_valid && down_engaged |->
                   $past(up_engaged, LAT_NOTCH))
  else $error("notch rule engaged_prefix: engaged on a sample the stage before was not");

  a_reset_passed_on :
  assert property (@(posedge clk) armed && down_valid && $past(up_reset_down, LAT_NOTCH) |->
                   down_reset_down)
  else $error("notch rule reset_passed_on: a reset from the stage before did not reach the next");

endmodule

bind lao_ifm_notch lao_ifm_notch_chk u_notch_chk (
    .clk            (clk),
    .rst_n_unit     (rst_n_q),
    .up_valid       (up.valid),
    .up_tags        (up.tags),
    .up_engaged     (up.engaged),
    .up_reset_down  (up.reset_down),
    .down_valid     (down.valid),
    .down_tags      (down.tags),
    .down_engaged   (down.engaged),
    .down_reset_down(down.reset_down),
    .frozen         (frozen_q),
    .z_re           (z_re_q),
    .z_im           (z_im_q),
    .seed_re        (staged_cmd.seed_re),
    .seed_im        (staged_cmd.seed_im)
);
