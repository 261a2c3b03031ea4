// Pulse blanker with look-ahead delay line and duty limit.
module lao_ifm_blank
  import lao_ifm_pkg::*;
#(
    parameter int unsigned LOOKAHEAD = 128
) (
    input logic clk,
    input logic rst_n,  // port reset, registered here

    lao_ifm_stream_if.dst up,
    lao_ifm_stream_if.src down,

    input blank_cfg_t staged_cfg,  // stable while the apply tag is in flight

    // WINDOW COUNTS AND EVENTS
    output logic [STATW-1:0] hits_hold,
    output logic [STATW-1:0] pulses_hold,
    output logic [STATW-1:0] blanked_hold,
    output logic [STATW-1:0] duty_hold,
    output logic             duty_event,

    // LIVE STATE
    output logic duty_limited
);

  localparam int unsigned FILL_W = $clog2(LOOKAHEAD + 1);
  localparam int unsigned INDEX_W = 17;  // saturates at 2^16
  localparam int unsigned THR_W = MAGW + 4;
  localparam cfg_t RESET_ALL = cfg_reset(1, LOOKAHEAD);
  localparam blank_cfg_t RESET_CFG = RESET_ALL.blank;

  // Line entries 1 to pre, counted back from the sample that has just entered.
  function automatic logic [LOOKAHEAD-1:0] pre_entries(logic [PREW-1:0] pre);
    logic [LOOKAHEAD-1:0] mask;
    for (int unsigned j = 0; j < LOOKAHEAD; j++) begin
      mask[j] = (j != 0) && (j <= 32'(pre));
    end
    return mask;
  endfunction

  // |-32768| is taken as 32767.
  function automatic logic [XW-2:0] part_abs(logic signed [XW-1:0] v);
    if (v == {1'b1, {(XW - 1) {1'b0}}}) return '1;
    return v[XW-1] ? (XW - 1)'(-v) : v[XW-2:0];
  endfunction

  // RESET
  // The blanker has no handshake output, so the port-open gate stays unconnected.
  logic rst_n_q;

  /* verilator lint_off PINCONNECTEMPTY */
  lao_reset #(
      .STAGES(2)
  ) u_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n    (rst_n_q),
      .port_open()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // INPUT REGISTER
  // Ports go straight into flops. The line shifts one cycle after a sample arrives, and the
  // detection of the sample sets its flags two cycles after the shift, before the next sample can
  // shift the line again.
  logic    in_valid;
  tags_t   in_tags;
  sample_t in_data;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      in_valid <= 1'b0;
      in_tags  <= '0;
    end else begin
      in_valid <= up.valid;
      in_tags  <= up.valid ? up.tags : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (up.valid) in_data <= up.data;
  end

  // DETECTION SETTINGS
  // A sample with the apply tag is detected under the staged settings, which are kept from then on.
  logic                 detect_enable;
  logic                 detect_fixed;
  logic [          4:0] detect_floor_shift;
  logic [          7:0] detect_ratio;
  logic [     MAGW-1:0] detect_thr;
  logic [    POSTW-1:0] detect_post;
  logic [LOOKAHEAD-1:0] pre_mask;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      detect_enable      <= RESET_CFG.enable;
      detect_fixed       <= RESET_CFG.fixed;
      detect_floor_shift <= RESET_CFG.floor_shift;
      detect_ratio       <= RESET_CFG.ratio;
      detect_thr         <= RESET_CFG.thr;
      detect_post        <= RESET_CFG.post;
      pre_mask           <= pre_entries(RESET_CFG.pre);
    end else if (up.valid && up.tags.apply) begin
      detect_enable      <= staged_cfg.enable;
      detect_fixed       <= staged_cfg.fixed;
      detect_floor_shift <= staged_cfg.floor_shift;
      detect_ratio       <= staged_cfg.ratio;
      detect_thr         <= staged_cfg.thr;
      detect_post        <= staged_cfg.post;
      pre_mask           <= pre_entries(staged_cfg.pre);
    end
  end

  // MAGNITUDE AND THRESHOLD
  logic [     XW-2:0] abs_re;
  logic [     XW-2:0] abs_im;
  logic [   MAGW-1:0] in_mag;
  logic [  THR_W-1:0] in_threshold;
  logic [  THR_W-1:0] relative_threshold;
  logic [INDEX_W-1:0] index;  // samples since reset
  logic [    FLW-1:0] floor_level;

  assign abs_re = part_abs(in_data.re);
  assign abs_im = part_abs(in_data.im);

  always_comb begin
    if (abs_re >= abs_im) begin
      in_mag = MAGW'(abs_re) + MAGW'(abs_im >> 1);
    end else begin
      in_mag = MAGW'(abs_im) + MAGW'(abs_re >> 1);
    end
  end

  assign relative_threshold = THR_W'((24'(floor_level[FLW-1:16]) * 24'(detect_ratio)) >> 4);

  always_comb begin
    if (detect_fixed) begin
      in_threshold = THR_W'(detect_thr);
    end else begin
      in_threshold = relative_threshold;
    end
  end

  // DETECTION STAGE 1
  logic              detect_valid1;
  logic              win_end1;
  logic              warm1;
  logic [ MAGW-1:0]  mag1;
  logic [THR_W-1:0]  threshold1;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      detect_valid1 <= 1'b0;
      win_end1      <= 1'b0;
    end else begin
      detect_valid1 <= in_valid;
      win_end1      <= in_tags.win_end;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mag1       <= in_mag;
      threshold1 <= in_threshold;
      warm1      <= (32'(index) >> detect_floor_shift) == 0;
    end
  end

  // HIT AND POST WINDOW
  logic             hit;
  logic [POSTW-1:0] post_count;
  logic [POSTW-1:0] post_next;
  logic [POSTW-1:0] post_left;

  assign hit       = !warm1 && (THR_W'(mag1) > threshold1);
  assign post_left = (post_count != 0) ? post_count - 1'b1 : '0;
  assign post_next = (hit && detect_post > post_left) ? detect_post : post_left;

  // DETECTION STAGE 2
  // The floor step is formed and shifted here, so the last stage only adds. It is one bit wider
  // than the floor, and never carries the floor outside its range.
  logic                detect_valid2;
  logic                win_end2;
  logic                hit2;
  logic                post_blank2;
  logic                settle2;  // warm-up or quiet sample, the floor follows it
  logic signed [FLW:0] floor_diff;
  logic signed [FLW:0] floor_step2;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      detect_valid2 <= 1'b0;
      win_end2      <= 1'b0;
      hit2          <= 1'b0;
      post_blank2   <= 1'b0;
      settle2       <= 1'b0;
      post_count    <= '0;
      index         <= '0;
    end else begin
      detect_valid2 <= detect_valid1;
      win_end2      <= win_end1;
      hit2          <= detect_valid1 && hit;
      post_blank2   <= detect_valid1 && (hit || post_count != 0);
      settle2       <= warm1 || (!hit && post_count == 0);
      if (detect_valid1) begin
        post_count <= post_next;
        if (!index[INDEX_W-1]) index <= index + 1'b1;
      end
    end
  end

  assign floor_diff = $signed({1'b0, mag1, 16'b0}) - $signed({1'b0, floor_level});

  always_ff @(posedge clk) begin
    if (detect_valid1) floor_step2 <= floor_diff >>> detect_floor_shift;
  end

  // FLOOR
  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      floor_level <= '0;
    end else if (detect_valid2 && (settle2 || duty_limited)) begin
      floor_level <= FLW'($signed({1'b0, floor_level}) + floor_step2);
    end
  end

  // HIT COUNTS
  logic             prev_hit;
  logic [STATW-1:0] hits_count;
  logic [STATW-1:0] pulses_count;
  logic             pulse_start;

  assign pulse_start = hit2 && !prev_hit;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      prev_hit     <= 1'b0;
      hits_count   <= '0;
      pulses_count <= '0;
      hits_hold    <= '0;
      pulses_hold  <= '0;
    end else if (detect_valid2) begin
      prev_hit <= hit2;
      if (win_end2) begin
        hits_hold    <= hits_count + STATW'(hit2);
        pulses_hold  <= pulses_count + STATW'(pulse_start);
        hits_count   <= '0;
        pulses_count <= '0;
      end else begin
        hits_count   <= hits_count + STATW'(hit2);
        pulses_count <= pulses_count + STATW'(pulse_start);
      end
    end
  end

  // DELAY LINE
  // Data, tags and flags of the line are not reset. Until the line holds LOOKAHEAD samples of the
  // stream, the oldest entry is replaced by a zero sample without tags or flag on its way out.
  sample_t              line_data  [LOOKAHEAD];
  tags_t                line_tags  [LOOKAHEAD];
  logic [LOOKAHEAD-1:0] blank_flags;
  logic [   FILL_W-1:0] fill;
  logic                 line_full;
  logic [LOOKAHEAD-1:0] flag_set;

  assign line_full = (fill == FILL_W'(LOOKAHEAD));

  always_ff @(posedge clk) begin
    if (in_valid) begin
      line_data[0] <= in_data;
      line_tags[0] <= in_tags;
      for (int unsigned k = 1; k < LOOKAHEAD; k++) begin
        line_data[k] <= line_data[k-1];
        line_tags[k] <= line_tags[k-1];
      end
    end
  end

  // The sample in entry 0 is flagged by its hit or an open post window, and a hit also flags the
  // pre samples behind it.
  assign flag_set = {{(LOOKAHEAD - 1) {1'b0}}, post_blank2} | (pre_mask & {LOOKAHEAD{hit2}});

  always_ff @(posedge clk) begin
    if (in_valid) begin
      blank_flags <= {blank_flags[LOOKAHEAD-2:0], 1'b0};
    end else if (detect_valid2 && detect_enable) begin
      blank_flags <= blank_flags | flag_set;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      fill <= '0;
    end else if (in_valid && !line_full) begin
      fill <= fill + 1'b1;
    end
  end

  // OUTPUT STAGE 1
  logic              out_valid1;
  tags_t             out_tags1;
  logic              want1;
  sample_t           out_data1;
  logic [       4:0] duty_shift;
  logic [ DUTYW-1:0] duty_max;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      out_valid1 <= 1'b0;
      out_tags1  <= '0;
      want1      <= 1'b0;
    end else begin
      out_valid1 <= in_valid;
      out_tags1  <= (in_valid && line_full) ? line_tags[LOOKAHEAD-1] : '0;
      want1      <= in_valid && line_full && blank_flags[LOOKAHEAD-1];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) out_data1 <= line_full ? line_data[LOOKAHEAD-1] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      duty_shift <= RESET_CFG.duty_shift;
      duty_max   <= RESET_CFG.duty_max;
    end else if (in_valid && line_full && line_tags[LOOKAHEAD-1].apply) begin
      duty_shift <= staged_cfg.duty_shift;
      duty_max   <= staged_cfg.duty_max;
    end
  end

  // DUTY LIMIT
  logic [DUTYW-1:0] duty_position;
  logic [DUTYW-1:0] duty_count;
  logic             duty_seen;
  logic [DUTYW-1:0] base_position;
  logic [DUTYW-1:0] base_count;
  logic             base_seen;
  logic [DUTYW-1:0] next_position;
  logic [DUTYW-1:0] next_count;
  logic             blank_now;
  logic             refuse_first;
  logic             duty_wrap;

  always_comb begin
    if (out_tags1.apply) begin
      base_position = '0;
      base_count    = '0;
      base_seen     = 1'b0;
    end else begin
      base_position = duty_position;
      base_count    = duty_count;
      base_seen     = duty_seen;
    end
  end

  assign blank_now     = want1 && (base_count < duty_max);
  assign refuse_first  = want1 && !blank_now && !base_seen;
  assign next_position = base_position + 1'b1;
  assign duty_wrap     = (32'(next_position) == (32'd1 << duty_shift));
  assign next_count    = duty_wrap ? '0 : base_count + DUTYW'(blank_now);

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      duty_position <= '0;
      duty_count    <= '0;
      duty_seen     <= 1'b0;
      duty_limited  <= 1'b0;
      duty_event    <= 1'b0;
    end else begin
      duty_event <= refuse_first;
      if (out_valid1) begin
        duty_position <= duty_wrap ? '0 : next_position;
        duty_count    <= next_count;
        duty_seen     <= !duty_wrap && (base_seen || refuse_first);
        duty_limited  <= next_count >= duty_max;
      end
    end
  end

  // OUTPUT STAGES 2 AND 3
  logic    out_valid2;
  tags_t   out_tags2;
  sample_t out_data2;
  logic    blanked2;
  logic    refused2;  // first refused sample of its duty window
  logic    down_valid;
  tags_t   down_tags;
  sample_t down_data;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      out_valid2 <= 1'b0;
      down_valid <= 1'b0;
      out_tags2  <= '0;
      down_tags  <= '0;
      blanked2   <= 1'b0;
      refused2   <= 1'b0;
    end else begin
      out_valid2 <= out_valid1;
      down_valid <= out_valid2;
      out_tags2  <= out_tags1;
      down_tags  <= out_tags2;
      blanked2   <= blank_now;
      refused2   <= refuse_first;
    end
  end

  // OUTPUT COUNTS
  // Counted a cycle after the decision, which keeps the duty compare off the 32-bit adders.
  logic [STATW-1:0] blanked_count;
  logic [STATW-1:0] duty_events;

  always_ff @(posedge clk) begin
    if (!rst_n_q) begin
      blanked_count <= '0;
      duty_events   <= '0;
      blanked_hold  <= '0;
      duty_hold     <= '0;
    end else if (out_valid2) begin
      if (out_tags2.win_end) begin
        blanked_hold  <= blanked_count + STATW'(blanked2);
        duty_hold     <= duty_events + STATW'(refused2);
        blanked_count <= '0;
        duty_events   <= '0;
      end else begin
        blanked_count <= blanked_count + STATW'(blanked2);
        duty_events   <= duty_events + STATW'(refused2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid1) out_data2 <= blank_now ? '0 : out_data1;
    if (out_valid2) down_data <= out_data2;
  end

  assign down.valid      = down_valid;
  assign down.data       = down_data;
  assign down.tags       = down_tags;
  assign down.engaged    = 1'b0;
  assign down.reset_down = 1'b0;

endmodule
