// One adaptive notch stage of the cascade.
module lao_ifm_notch
  import lao_ifm_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input logic clk,
    input logic rst_n,  // port reset, registered here

    lao_ifm_stream_if.dst up,
    lao_ifm_stream_if.src down,

    input notch_cfg_t staged_cfg,  // stable while the apply tag is in flight
    input stage_cmd_t staged_cmd,  // stable while the command tag is in flight

    // WINDOW COUNT AND EVENTS
    output logic [STATW-1:0] sat_hold,  // saturated samples of the last completed window
    output logic             engage_event,
    output logic             disengage_event,
    output logic             sat_event,

    // LIVE STATE
    output logic                 engaged,
    output logic                 frozen,
    output logic signed [ZW-1:0] zero_re,
    output logic signed [ZW-1:0] zero_im,
    output logic [15:0]          zero_mag  // squared magnitude, 2^-16 units
);
endmodule
