// Input stage of the front end: overrun rule, mark and tags, statistics window and input power.
module lao_ifm_in
  import lao_ifm_pkg::*;
(
    input logic clk,
    input logic rst_n,  // port reset, registered here

    // SAMPLE PORT
    input logic       in_valid,
    input logic [7:0] in_i,
    input logic [7:0] in_q,
    input logic       in_strobe,

    // REQUESTS FROM THE REGISTER FILE
    input logic       apply_go,           // one cycle, in the cycle after the apply is accepted
    input logic       command_go,         // one cycle, in the cycle after the command is accepted
    input logic [4:0] staged_stat_shift,  // stable while the apply tag is in flight

    lao_ifm_stream_if.src down,

    // WINDOW COUNT AND EVENTS
    output logic [STATW-1:0] in_power_hold,  // input power of the last completed window
    output logic             overrun_event
);

  localparam cfg_t RESET_CFG = cfg_reset(1, 16);

  logic unit_rst_n;

  lao_reset u_reset (
      .clk,
      .rst_n_in (rst_n),
      .rst_n    (unit_rst_n),
      .port_open()
  );

  // TAKE OR DROP
  // A sample taken at an edge blocks the next two edges. The check counts from taken samples only,
  // so a dropped sample does not move it.
  logic       s1_valid;
  logic       s2_valid;
  logic       taken;
  logic       strobe_last;
  logic       strobe_edge;
  logic       mark_wait;
  logic       apply_seen;
  logic       apply_armed;
  logic       command_seen;
  logic       command_armed;
  logic       s1_mark;
  logic       s1_apply;
  logic       s1_command;
  logic signed [7:0] s1_i;
  logic signed [7:0] s1_q;

  assign taken       = in_valid && !s1_valid && !s2_valid;
  assign strobe_edge = in_strobe && !strobe_last;

  // The history flop runs through reset, so the first edge after reset is judged on the port alone.
  always_ff @(posedge clk) begin
    strobe_last <= in_strobe;
  end

  // The request pulse is registered once more before it arms the tag, which puts the tag on the
  // first sample taken three edges or more after the write was accepted.
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      s1_valid      <= 1'b0;
      s1_mark       <= 1'b0;
      s1_apply      <= 1'b0;
      s1_command    <= 1'b0;
      mark_wait     <= 1'b0;
      apply_seen    <= 1'b0;
      apply_armed   <= 1'b0;
      command_seen  <= 1'b0;
      command_armed <= 1'b0;
      overrun_event <= 1'b0;
    end else begin
      s1_valid      <= taken;
      overrun_event <= in_valid && !taken;
      apply_seen    <= apply_go;
      command_seen  <= command_go;
      if (taken) begin
        s1_mark    <= mark_wait || strobe_edge;
        s1_apply   <= apply_armed;
        s1_command <= command_armed;
      end
      mark_wait     <= !taken && (mark_wait || strobe_edge);
      apply_armed   <= (apply_armed && !taken) || apply_seen;
      command_armed <= (command_armed && !taken) || command_seen;
    end
  end

  always_ff @(posedge clk) begin
    if (taken) begin
      s1_i <= in_i;
      s1_q <= in_q;
    end
  end

  // STATISTICS WINDOW
  // The window length is fixed at the first sample of each window, from the configuration that
  // sample is processed under.
  logic [      4:0] stat_shift;
  logic [      4:0] shift_now;
  logic [      4:0] win_shift;
  logic [      4:0] len_now;
  logic [     15:0] win_pos;
  logic             win_end;
  logic [     16:0] win_last;
  logic signed [15:0] square_i;
  logic signed [15:0] square_q;
  logic [     15:0] s2_power;
  logic             s2_end;
  logic [STATW-1:0] power_sum;

  assign shift_now = s1_apply ? staged_stat_shift : stat_shift;
  assign len_now   = (win_pos == '0) ? shift_now : win_shift;
  assign win_last  = (17'd1 << len_now) - 17'd1;
  assign win_end   = {1'b0, win_pos} == win_last;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      s2_valid   <= 1'b0;
      stat_shift <= RESET_CFG.stat_shift;
      win_shift  <= RESET_CFG.stat_shift;
      win_pos    <= '0;
      s2_end     <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_end   <= s1_valid && win_end;
      if (s1_valid) begin
        stat_shift <= shift_now;
        win_shift  <= len_now;
        win_pos    <= win_end ? '0 : win_pos + 16'd1;
      end
    end
  end

  // OUTPUT HOP
  // Each square is at most 2^14, so the sum of two fits 16 bits unsigned.
  assign square_i = s1_i * s1_i;
  assign square_q = s1_q * s1_q;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      down.valid <= 1'b0;
      down.tags  <= '0;
    end else begin
      down.valid <= s1_valid;
      if (s1_valid) down.tags <= '{mark: s1_mark, apply: s1_apply, command: s1_command,
                                   win_end: win_end};
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      down.data.re <= XW'(s1_i) <<< XF;
      down.data.im <= XW'(s1_q) <<< XF;
      s2_power     <= 16'(square_i) + 16'(square_q);
    end
  end

  assign down.engaged    = 1'b1;
  assign down.reset_down = 1'b0;

  // INPUT POWER
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      power_sum     <= '0;
      in_power_hold <= '0;
    end else if (s2_valid) begin
      if (s2_end) begin
        power_sum     <= '0;
        in_power_hold <= power_sum + STATW'(s2_power);
      end else begin
        power_sum <= power_sum + STATW'(s2_power);
      end
    end
  end

endmodule
