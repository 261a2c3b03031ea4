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

    // TAGGED SAMPLES LEAVING
    output logic apply_done,    // in the cycle of the sample's out_valid
    output logic command_done,
    output logic snapshot,      // one cycle later, with the counts of the window complete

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
  // The apply tag picks the gain in the first cycle, which also forms the products of the sample
  // with the two nibbles of the mantissa. The second cycle adds them with the rounding constant,
  // so that the variable shift of the third cycle starts from a flop.
  localparam int unsigned PW = XW + 5;  // stream part times an unsigned nibble

  out_cfg_t                active;
  out_cfg_t                gain;
  logic signed [      4:0] nibble_lo;
  logic signed [      4:0] nibble_hi;
  logic                    s1_valid;
  tags_t                   s1_tags;
  logic        [      4:0] s1_shift;
  logic signed [   RW-1:0] s1_half;
  logic signed [   PW-1:0] s1_lo_re;
  logic signed [   PW-1:0] s1_lo_im;
  logic signed [   PW-1:0] s1_hi_re;
  logic signed [   PW-1:0] s1_hi_im;
  logic                    s2_valid;
  tags_t                   s2_tags;
  logic        [      4:0] s2_shift;
  logic signed [   RW-1:0] s2_re;
  logic signed [   RW-1:0] s2_im;

  assign gain      = up.tags.apply ? staged_cfg : active;
  assign nibble_lo = signed'({1'b0, gain.mant[3:0]});
  assign nibble_hi = signed'({1'b0, gain.mant[7:4]});

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      active   <= RESET_CFG.gain;
      s1_valid <= 1'b0;
      s1_tags  <= '0;
      s2_valid <= 1'b0;
      s2_tags  <= '0;
    end else begin
      s1_valid <= up.valid;
      s2_valid <= s1_valid;
      if (up.valid) begin
        active  <= gain;
        s1_tags <= up.tags;
      end
      if (s1_valid) s2_tags <= s1_tags;
    end
  end

  always_ff @(posedge clk) begin
    if (up.valid) begin
      s1_shift <= gain.shift;
      s1_half  <= RW'(1) <<< (gain.shift - 5'd1);
      s1_lo_re <= PW'(up.data.re) * PW'(nibble_lo);
      s1_lo_im <= PW'(up.data.im) * PW'(nibble_lo);
      s1_hi_re <= PW'(up.data.re) * PW'(nibble_hi);
      s1_hi_im <= PW'(up.data.im) * PW'(nibble_hi);
    end
    if (s1_valid) begin
      s2_shift <= s1_shift;
      s2_re    <= (RW'(s1_hi_re) <<< 4) + RW'(s1_lo_re) + s1_half;
      s2_im    <= (RW'(s1_hi_im) <<< 4) + RW'(s1_lo_im) + s1_half;
    end
  end

  // ROUNDING, SATURATION AND PORT
  function automatic logic signed [7:0] sat8(input logic signed [RW-1:0] v);
    if (v > RW'(127)) return 8'sd127;
    if (v < -RW'(128)) return -8'sd128;
    return v[7:0];
  endfunction

  logic signed [RW-1:0] rounded_re;
  logic signed [RW-1:0] rounded_im;
  logic                 clip_now;
  logic                 s3_win_end;
  logic                 s3_clip;

  assign rounded_re = s2_re >>> s2_shift;
  assign rounded_im = s2_im >>> s2_shift;
  assign clip_now   = rounded_re != RW'(sat8(rounded_re)) || rounded_im != RW'(sat8(rounded_im));

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      out_valid    <= 1'b0;
      out_strobe   <= 1'b0;
      apply_done   <= 1'b0;
      command_done <= 1'b0;
      clip_event   <= 1'b0;
      s3_win_end   <= 1'b0;
      s3_clip      <= 1'b0;
    end else begin
      out_valid    <= s2_valid;
      out_strobe   <= s2_valid && s2_tags.mark;
      apply_done   <= s2_valid && s2_tags.apply;
      command_done <= s2_valid && s2_tags.command;
      clip_event   <= s2_valid && clip_now;
      s3_win_end   <= s2_valid && s2_tags.win_end;
      s3_clip      <= s2_valid && clip_now;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      out_i <= sat8(rounded_re);
      out_q <= sat8(rounded_im);
    end
  end

  // CLIP COUNT AND OUTPUT POWER
  // The counts take the sample from the port flops in the cycle after it leaves, and the snapshot
  // pulse follows them by that cycle, so the register file loads the completed counts.
  logic signed [     15:0] square_re;
  logic signed [     15:0] square_im;
  logic        [     15:0] power;
  logic        [STATW-1:0] clip_count;
  logic        [STATW-1:0] power_sum;
  logic signed [      7:0] port_re;
  logic signed [      7:0] port_im;

  assign port_re   = out_i;
  assign port_im   = out_q;
  assign square_re = port_re * port_re;
  assign square_im = port_im * port_im;
  assign power     = 16'(square_re) + 16'(square_im);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      clip_count     <= '0;
      power_sum      <= '0;
      clip_hold      <= '0;
      out_power_hold <= '0;
      snapshot       <= 1'b0;
    end else begin
      snapshot <= s3_win_end;
      if (out_valid) begin
        if (s3_win_end) begin
          clip_count     <= '0;
          power_sum      <= '0;
          clip_hold      <= clip_count + STATW'(s3_clip);
          out_power_hold <= power_sum + STATW'(power);
        end else begin
          clip_count <= clip_count + STATW'(s3_clip);
          power_sum  <= power_sum + STATW'(power);
        end
      end
    end
  end

endmodule
