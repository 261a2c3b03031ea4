// Word lengths, settings and tags of the interference mitigation front end.
package lao_ifm_pkg;

  // STREAM AND STATE WIDTHS
  localparam int unsigned XW = 16;  // stream part, 6 fraction bits
  localparam int unsigned XF = 6;
  localparam int unsigned AW = 28;  // notch filter state part, 6 fraction bits
  localparam int unsigned ZW = 20;  // notch zero part, 18 fraction bits
  localparam int unsigned ZF = 18;
  localparam int unsigned PWW = 28;  // notch power estimate, 8 fraction bits
  localparam int unsigned ECW = 16;  // engagement counter
  localparam int unsigned RUNW = 11;  // notch pulse run, saturating at PULSE_RUN
  localparam int unsigned PULSE_RUN = 1024;
  localparam int unsigned MAGW = 16;  // blanker magnitude, 6 fraction bits
  localparam int unsigned FLW = 32;  // blanker floor, 16 fraction bits below the magnitude
  localparam int unsigned POSTW = 12;
  localparam int unsigned PREW = 7;
  localparam int unsigned DUTYW = 17;
  localparam int unsigned STATW = 32;  // window counts and power sums

  // PIPELINE LATENCY IN CYCLES
  localparam int unsigned LAT_IN = 2;
  localparam int unsigned LAT_NOTCH = 6;
  localparam int unsigned LAT_BLANK = 4;
  localparam int unsigned LAT_OUT = 3;

  typedef struct packed {
    logic signed [XW-1:0] re;
    logic signed [XW-1:0] im;
  } sample_t;

  // Tags travel with their sample through every unit and the delay line.
  typedef struct packed {
    logic mark;     // measurement mark
    logic apply;    // first sample under the staged settings
    logic command;  // first sample after the staged stage command
    logic win_end;  // last sample of a statistics window
  } tags_t;

  // SETTINGS
  // The register file clamps every field to its range before staging, so units use them as given.
  typedef struct packed {
    logic [3:0]      pole_shift;   // r, 2 to 10
    logic [4:0]      step_shift;   // s, 8 to 20
    logic [3:0]      pulse_shift;  // 0 to 15
    logic [2:0]      stages;       // 0 to NUM_NOTCH
    logic [15:0]     on_thr;
    logic [15:0]     off_thr;
    logic [ECW-1:0]  eng_count;    // 1 to 65535
    logic [ECW-1:0]  dis_count;    // 1 to 65535
  } notch_cfg_t;

  typedef struct packed {
    logic              enable;
    logic              fixed;
    logic [4:0]        floor_shift;  // K, 4 to 16
    logic [7:0]        ratio;        // 4 fraction bits
    logic [MAGW-1:0]   thr;
    logic [PREW-1:0]   pre;          // 0 to LOOKAHEAD - 1
    logic [POSTW-1:0]  post;
    logic [4:0]        duty_shift;   // 8 to 16
    logic [DUTYW-1:0]  duty_max;     // 0 to 65536
  } blank_cfg_t;

  typedef struct packed {
    logic [7:0] mant;
    logic [4:0] shift;  // 7 to 20
  } out_cfg_t;

  typedef struct packed {
    notch_cfg_t notch;
    blank_cfg_t blank;
    out_cfg_t   gain;
    logic [4:0] stat_shift;  // 8 to 16
  } cfg_t;

  typedef enum logic [2:0] {
    CMD_NONE    = 3'd0,
    CMD_FREEZE  = 3'd1,
    CMD_RELEASE = 3'd2,
    CMD_SEED    = 3'd3,
    CMD_RESET   = 3'd4
  } cmd_op_e;

  typedef struct packed {
    logic [1:0]           stage;
    cmd_op_e              op;
    logic signed [ZW-1:0] seed_re;
    logic signed [ZW-1:0] seed_im;
  } stage_cmd_t;

  // RESET SETTINGS
  function automatic cfg_t cfg_reset(int unsigned num_notch, int unsigned lookahead);
    cfg_t cfg;
    cfg.notch.pole_shift  = 4'd6;
    cfg.notch.step_shift  = 5'd15;
    cfg.notch.pulse_shift = 4'd4;
    cfg.notch.stages      = 3'(num_notch);
    cfg.notch.on_thr      = 16'hC000;
    cfg.notch.off_thr     = 16'h8000;
    cfg.notch.eng_count   = 16'd1024;
    cfg.notch.dis_count   = 16'd4096;
    cfg.blank.enable      = 1'b1;
    cfg.blank.fixed       = 1'b0;
    cfg.blank.floor_shift = 5'd12;
    cfg.blank.ratio       = 8'h50;
    cfg.blank.thr         = 16'h1000;
    cfg.blank.pre         = PREW'((lookahead - 1 < 112) ? lookahead - 1 : 112);
    cfg.blank.post        = 12'd112;
    cfg.blank.duty_shift  = 5'd16;
    cfg.blank.duty_max    = 17'd16384;
    cfg.gain.mant         = 8'd128;
    cfg.gain.shift        = 5'd13;
    cfg.stat_shift        = 5'd16;
    return cfg;
  endfunction

endpackage
