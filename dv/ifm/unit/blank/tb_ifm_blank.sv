// Unit testbench top of the pulse blanker, with flat ports for the C++ harness.
module tb_ifm_blank
  import lao_ifm_pkg::*;
#(
    parameter int unsigned LOOKAHEAD = 128
) (
    input logic clk,
    input logic rst_n,

    // UP STREAM
    input logic          up_valid,
    input logic [XW-1:0] up_re,
    input logic [XW-1:0] up_im,
    input logic [   3:0] up_tags,  // mark, apply, command, win_end from the top bit down
    input logic          up_engaged,
    input logic          up_reset_down,

    // STAGED SETTINGS
    input logic             cfg_enable,
    input logic             cfg_fixed,
    input logic [      4:0] cfg_floor_shift,
    input logic [      7:0] cfg_ratio,
    input logic [ MAGW-1:0] cfg_thr,
    input logic [ PREW-1:0] cfg_pre,
    input logic [POSTW-1:0] cfg_post,
    input logic [      4:0] cfg_duty_shift,
    input logic [DUTYW-1:0] cfg_duty_max,

    // DOWN STREAM
    output logic          down_valid,
    output logic [XW-1:0] down_re,
    output logic [XW-1:0] down_im,
    output logic [   3:0] down_tags,
    output logic          down_engaged,
    output logic          down_reset_down,

    // COUNTS AND EVENTS
    output logic [STATW-1:0] hits_hold,
    output logic [STATW-1:0] pulses_hold,
    output logic [STATW-1:0] blanked_hold,
    output logic [STATW-1:0] duty_hold,
    output logic             duty_event,
    output logic             duty_limited
);

  lao_ifm_stream_if up ();
  lao_ifm_stream_if down ();
  blank_cfg_t staged_cfg;

  assign up.valid      = up_valid;
  assign up.data.re    = up_re;
  assign up.data.im    = up_im;
  assign up.tags       = up_tags;
  assign up.engaged    = up_engaged;
  assign up.reset_down = up_reset_down;

  assign staged_cfg.enable      = cfg_enable;
  assign staged_cfg.fixed       = cfg_fixed;
  assign staged_cfg.floor_shift = cfg_floor_shift;
  assign staged_cfg.ratio       = cfg_ratio;
  assign staged_cfg.thr         = cfg_thr;
  assign staged_cfg.pre         = cfg_pre;
  assign staged_cfg.post        = cfg_post;
  assign staged_cfg.duty_shift  = cfg_duty_shift;
  assign staged_cfg.duty_max    = cfg_duty_max;

  lao_ifm_blank #(
      .LOOKAHEAD(LOOKAHEAD)
  ) u_blank (
      .clk         (clk),
      .rst_n       (rst_n),
      .up          (up),
      .down        (down),
      .staged_cfg  (staged_cfg),
      .hits_hold   (hits_hold),
      .pulses_hold (pulses_hold),
      .blanked_hold(blanked_hold),
      .duty_hold   (duty_hold),
      .duty_event  (duty_event),
      .duty_limited(duty_limited)
  );

  assign down_valid      = down.valid;
  assign down_re         = down.data.re;
  assign down_im         = down.data.im;
  assign down_tags       = down.tags;
  assign down_engaged    = down.engaged;
  assign down_reset_down = down.reset_down;

endmodule
