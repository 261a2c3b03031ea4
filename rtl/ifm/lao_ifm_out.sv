// Output stage of the front end: gain, rounding and saturation to 8 bits, output statistics.
module lao_ifm_out
  import lao_ifm_pkg::*;
(
    input logic clk,
    input logic rst_n,  // port reset, registered here

    lao_ifm_stream_if.dst up,

    input out_cfg_t staged_cfg,  // stable while the apply tag is in flight

    // SAMPLE PORT
    output logic       out_valid,
    output logic [7:0] out_i,
    output logic [7:0] out_q,
    output logic       out_strobe,

    // TAGGED SAMPLES LEAVING, IN THE CYCLE OF THEIR out_valid
    output logic apply_done,
    output logic command_done,
    output logic snapshot,

    // WINDOW COUNTS AND EVENTS
    output logic [STATW-1:0] clip_hold,
    output logic [STATW-1:0] out_power_hold,
    output logic             clip_event
);

  localparam cfg_t RESET_CFG = cfg_reset(1, 16);
  localparam int unsigned VW = XW + 9;  // stream part times the unsigned mantissa
  localparam int unsigned RW = VW + 1;  // room for the rounding constant

  logic unit_rst_n;

  lao_reset u_reset (
      .clk,
      .rst_n_in (rst_n),
      .rst_n    (unit_rst_n),
      .port_open()
  );

  // GAIN
  // The sample is multiplied by the active and by the staged gain, and the apply tag picks one of
  // the two sums, so that the tag does not reach the multiplier inputs. The rounding constant is
  // added in each multiplier's own sum, which keeps the variable shift of the next cycle short.
  function automatic logic signed [RW-1:0] scaled(input logic signed [XW-1:0] x,
                                                  input out_cfg_t g);
    logic signed [8:0] mant;
    mant = signed'({1'b0, g.mant});
    return RW'(VW'(x) * VW'(mant)) + (RW'(1) <<< (g.shift - 5'd1));
  endfunction

  out_cfg_t                active;
  out_cfg_t                gain;
  logic                    s1_valid;
  tags_t                   s1_tags;
  logic        [      4:0] s1_shift;
  logic signed [   RW-1:0] s1_re;
  logic signed [   RW-1:0] s1_im;
  logic signed [   RW-1:0] staged_re;
  logic signed [   RW-1:0] staged_im;
  logic signed [   RW-1:0] active_re;
  logic signed [   RW-1:0] active_im;

  assign gain      = up.tags.apply ? staged_cfg : active;
  assign staged_re = scaled(up.data.re, staged_cfg);
  assign staged_im = scaled(up.data.im, staged_cfg);
  assign active_re = scaled(up.data.re, active);
  assign active_im = scaled(up.data.im, active);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      active   <= RESET_CFG.gain;
      s1_valid <= 1'b0;
      s1_tags  <= '0;
    end else begin
      s1_valid <= up.valid;
      if (up.valid) begin
        active  <= gain;
        s1_tags <= up.tags;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (up.valid) begin
      s1_shift <= gain.shift;
      s1_re    <= up.tags.apply ? staged_re : active_re;
      s1_im    <= up.tags.apply ? staged_im : active_im;
    end
  end

  // ROUNDING AND SATURATION
  function automatic logic signed [7:0] sat8(input logic signed [RW-1:0] v);
    if (v > RW'(127)) return 8'sd127;
    if (v < -RW'(128)) return -8'sd128;
    return v[7:0];
  endfunction

  logic signed [RW-1:0] rounded_re;
  logic signed [RW-1:0] rounded_im;
  logic                 clip_now;
  logic                 s2_valid;
  tags_t                s2_tags;
  logic                 s2_clip;
  logic signed [   7:0] s2_re;
  logic signed [   7:0] s2_im;

  assign rounded_re = s1_re >>> s1_shift;
  assign rounded_im = s1_im >>> s1_shift;
  assign clip_now   = rounded_re != RW'(sat8(rounded_re)) || rounded_im != RW'(sat8(rounded_im));

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      s2_valid <= 1'b0;
      s2_tags  <= '0;
      s2_clip  <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_tags <= s1_tags;
        s2_clip <= clip_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_re <= sat8(rounded_re);
      s2_im <= sat8(rounded_im);
    end
  end

  // PORT AND PULSES
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      out_valid    <= 1'b0;
      out_strobe   <= 1'b0;
      apply_done   <= 1'b0;
      command_done <= 1'b0;
      snapshot     <= 1'b0;
      clip_event   <= 1'b0;
    end else begin
      out_valid    <= s2_valid;
      out_strobe   <= s2_valid && s2_tags.mark;
      apply_done   <= s2_valid && s2_tags.apply;
      command_done <= s2_valid && s2_tags.command;
      snapshot     <= s2_valid && s2_tags.win_end;
      clip_event   <= s2_valid && s2_clip;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      out_i <= s2_re;
      out_q <= s2_im;
    end
  end

  // CLIP COUNT AND OUTPUT POWER
  logic signed [  15:0] square_re;
  logic signed [  15:0] square_im;
  logic        [  15:0] power;
  logic        [STATW-1:0] clip_count;
  logic        [STATW-1:0] power_sum;

  assign square_re = s2_re * s2_re;
  assign square_im = s2_im * s2_im;
  assign power     = 16'(square_re) + 16'(square_im);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      clip_count     <= '0;
      power_sum      <= '0;
      clip_hold      <= '0;
      out_power_hold <= '0;
    end else if (s2_valid) begin
      if (s2_tags.win_end) begin
        clip_count     <= '0;
        power_sum      <= '0;
        clip_hold      <= clip_count + STATW'(s2_clip);
        out_power_hold <= power_sum + STATW'(power);
      end else begin
        clip_count <= clip_count + STATW'(s2_clip);
        power_sum  <= power_sum + STATW'(power);
      end
    end
  end

endmodule
