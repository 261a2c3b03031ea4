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
endmodule
