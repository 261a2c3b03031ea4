// Flat-port wrapper of one notch stage for the C++ testbench.
module tb_ifm_notch
  import lao_ifm_pkg::*;
#(
    parameter int unsigned STAGE = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 up_valid,
    input logic signed [XW-1:0] up_re,
    input logic signed [XW-1:0] up_im,
    input logic [3:0]           up_tags,  // mark, apply, command, window end
    input logic                 up_engaged,
    input logic                 up_reset_down,

    input logic [3:0]     cfg_pole_shift,
    input logic [4:0]     cfg_step_shift,
    input logic [3:0]     cfg_pulse_shift,
    input logic [2:0]     cfg_stages,
    input logic [15:0]    cfg_on_thr,
    input logic [15:0]    cfg_off_thr,
    input logic [ECW-1:0] cfg_eng_count,
    input logic [ECW-1:0] cfg_dis_count,

    input logic [1:0]           cmd_stage,
    input logic [2:0]           cmd_op,
    input logic signed [ZW-1:0] cmd_seed_re,
    input logic signed [ZW-1:0] cmd_seed_im,

    output logic                 down_valid,
    output logic signed [XW-1:0] down_re,
    output logic signed [XW-1:0] down_im,
    output logic [3:0]           down_tags,
    output logic                 down_engaged,
    output logic                 down_reset_down,

    output logic [STATW-1:0]     sat_hold,
    output logic                 engage_event,
    output logic                 disengage_event,
    output logic                 sat_event,
    output logic                 engaged,
    output logic                 frozen,
    output logic signed [ZW-1:0] zero_re,
    output logic signed [ZW-1:0] zero_im,
    output logic [15:0]          zero_mag,
    output logic [1:0]           stage_index  // STAGE of the build, for the harness
);

  lao_ifm_stream_if up ();
  lao_ifm_stream_if down ();
  notch_cfg_t staged_cfg;
  stage_cmd_t staged_cmd;

  assign up.valid      = up_valid;
  assign up.data.re    = up_re;
  assign up.data.im    = up_im;
  assign up.tags       = up_tags;
  assign up.engaged    = up_engaged;
  assign up.reset_down = up_reset_down;

  assign staged_cfg.pole_shift  = cfg_pole_shift;
  assign staged_cfg.step_shift  = cfg_step_shift;
  assign staged_cfg.pulse_shift = cfg_pulse_shift;
  assign staged_cfg.stages      = cfg_stages;
  assign staged_cfg.on_thr      = cfg_on_thr;
  assign staged_cfg.off_thr     = cfg_off_thr;
  assign staged_cfg.eng_count   = cfg_eng_count;
  assign staged_cfg.dis_count   = cfg_dis_count;

  assign staged_cmd.stage   = cmd_stage;
  assign staged_cmd.op      = cmd_op_e'(cmd_op);
  assign staged_cmd.seed_re = cmd_seed_re;
  assign staged_cmd.seed_im = cmd_seed_im;

  lao_ifm_notch #(
      .STAGE(STAGE)
  ) u_notch (
      .clk            (clk),
      .rst_n          (rst_n),
      .up             (up.dst),
      .down           (down.src),
      .staged_cfg     (staged_cfg),
      .staged_cmd     (staged_cmd),
      .sat_hold       (sat_hold),
      .engage_event   (engage_event),
      .disengage_event(disengage_event),
      .sat_event      (sat_event),
      .engaged        (engaged),
      .frozen         (frozen),
      .zero_re        (zero_re),
      .zero_im        (zero_im),
      .zero_mag       (zero_mag)
  );

  assign stage_index     = 2'(STAGE);
  assign down_valid      = down.valid;
  assign down_re         = down.data.re;
  assign down_im         = down.data.im;
  assign down_tags       = down.tags;
  assign down_engaged    = down.engaged;
  assign down_reset_down = down.reset_down;

endmodule
