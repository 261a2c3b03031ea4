// Interference mitigation front end with flat ports: notch cascade, pulse blanker and output gain.
module lao_ifm_top
  import lao_ifm_pkg::*;
#(
    parameter int unsigned NUM_NOTCH = 4,
    parameter int unsigned LOOKAHEAD = 128
) (
    input logic clk,
    input logic rst_n,

    // SAMPLES AND MARK
    input  logic       in_valid,
    input  logic [7:0] in_i,
    input  logic [7:0] in_q,
    input  logic       in_strobe,
    output logic       out_valid,
    output logic [7:0] out_i,
    output logic [7:0] out_q,
    output logic       out_strobe,

    // REGISTERS
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [11:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [11:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    output logic irq
);

  // BUILD CHECKS
  if (NUM_NOTCH < 1 || NUM_NOTCH > 4) begin : g_num_notch_check
    $fatal(1, "NUM_NOTCH must lie in 1 to 4");
  end
  if (LOOKAHEAD < 16 || LOOKAHEAD > 128) begin : g_lookahead_check
    $fatal(1, "LOOKAHEAD must lie in 16 to 128");
  end

  // UNIT CONNECTIONS
  // Hop k feeds notch stage k, hop NUM_NOTCH the blanker and the last hop the output stage.
  lao_ifm_stream_if hop[NUM_NOTCH+2] ();
  lao_axil_if #(.ADDR_W(12)) axil ();

  cfg_t                            staged_cfg;
  stage_cmd_t                      staged_cmd;
  logic                            apply_go;
  logic                            command_go;
  logic                            apply_done;
  logic                            command_done;
  logic                            snapshot;
  logic                            overrun_event;
  logic                            duty_event;
  logic                            clip_event;
  logic                            duty_limited;
  logic       [NUM_NOTCH-1:0]      engage_event;
  logic       [NUM_NOTCH-1:0]      disengage_event;
  logic       [NUM_NOTCH-1:0]      sat_event;
  logic       [NUM_NOTCH-1:0]      engaged;
  logic       [NUM_NOTCH-1:0]      frozen;
  logic       [NUM_NOTCH-1:0][ZW-1:0] zero_re;
  logic       [NUM_NOTCH-1:0][ZW-1:0] zero_im;
  logic       [NUM_NOTCH-1:0][  15:0] zero_mag;
  logic       [NUM_NOTCH-1:0][STATW-1:0] sat_hold;
  logic       [STATW-1:0]          in_power_hold;
  logic       [STATW-1:0]          hits_hold;
  logic       [STATW-1:0]          pulses_hold;
  logic       [STATW-1:0]          blanked_hold;
  logic       [STATW-1:0]          duty_hold;
  logic       [STATW-1:0]          clip_hold;
  logic       [STATW-1:0]          out_power_hold;

  // REGISTER PORT
  assign axil.awvalid   = s_axil_awvalid;
  assign axil.awaddr    = s_axil_awaddr;
  assign axil.wvalid    = s_axil_wvalid;
  assign axil.wdata     = s_axil_wdata;
  assign axil.wstrb     = s_axil_wstrb;
  assign axil.bready    = s_axil_bready;
  assign axil.arvalid   = s_axil_arvalid;
  assign axil.araddr    = s_axil_araddr;
  assign axil.rready    = s_axil_rready;
  assign s_axil_awready = axil.awready;
  assign s_axil_wready  = axil.wready;
  assign s_axil_bvalid  = axil.bvalid;
  assign s_axil_bresp   = axil.bresp;
  assign s_axil_arready = axil.arready;
  assign s_axil_rvalid  = axil.rvalid;
  assign s_axil_rdata   = axil.rdata;
  assign s_axil_rresp   = axil.rresp;

  lao_ifm_regs #(
      .NUM_NOTCH(NUM_NOTCH),
      .LOOKAHEAD(LOOKAHEAD)
  ) u_regs (
      .clk,
      .rst_n,
      .axil,
      .staged_cfg,
      .staged_cmd,
      .apply_go,
      .command_go,
      .apply_done,
      .command_done,
      .snapshot,
      .overrun_event,
      .engage_event,
      .disengage_event,
      .sat_event,
      .duty_event,
      .clip_event,
      .in_power_hold,
      .sat_hold,
      .hits_hold,
      .pulses_hold,
      .blanked_hold,
      .duty_hold,
      .clip_hold,
      .out_power_hold,
      .duty_limited,
      .engaged,
      .frozen,
      .zero_re,
      .zero_im,
      .zero_mag,
      .irq
  );

  // INPUT STAGE
  lao_ifm_in u_in (
      .clk,
      .rst_n,
      .in_valid,
      .in_i,
      .in_q,
      .in_strobe,
      .apply_go,
      .command_go,
      .staged_stat_shift(staged_cfg.stat_shift),
      .down             (hop[0]),
      .in_power_hold,
      .overrun_event
  );

  // NOTCH CASCADE
  for (genvar k = 0; k < NUM_NOTCH; k++) begin : g_notch
    lao_ifm_notch #(
        .STAGE(k)
    ) u_notch (
        .clk,
        .rst_n,
        .up             (hop[k]),
        .down           (hop[k+1]),
        .staged_cfg     (staged_cfg.notch),
        .staged_cmd,
        .sat_hold       (sat_hold[k]),
        .engage_event   (engage_event[k]),
        .disengage_event(disengage_event[k]),
        .sat_event      (sat_event[k]),
        .engaged        (engaged[k]),
        .frozen         (frozen[k]),
        .zero_re        (zero_re[k]),
        .zero_im        (zero_im[k]),
        .zero_mag       (zero_mag[k])
    );
  end

  // BLANKER
  lao_ifm_blank #(
      .LOOKAHEAD(LOOKAHEAD)
  ) u_blank (
      .clk,
      .rst_n,
      .up        (hop[NUM_NOTCH]),
      .down      (hop[NUM_NOTCH+1]),
      .staged_cfg(staged_cfg.blank),
      .hits_hold,
      .pulses_hold,
      .blanked_hold,
      .duty_hold,
      .duty_event,
      .duty_limited
  );

  // OUTPUT STAGE
  lao_ifm_out u_out (
      .clk,
      .rst_n,
      .up        (hop[NUM_NOTCH+1]),
      .staged_cfg(staged_cfg.gain),
      .out_valid,
      .out_i,
      .out_q,
      .out_strobe,
      .apply_done,
      .command_done,
      .snapshot,
      .clip_hold,
      .out_power_hold,
      .clip_event
  );

endmodule
