// Reports the acquisition engine's capture times and result handshakes to the C++ harness.
module lao_acq_hook
  import lao_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  capture_start,
    input logic     [TIME_W-1:0] capture_time,
    input logic                  res_valid,
    input logic                  res_ready,
    input acq_res_t              res,
    input logic                  ack_valid,
    input logic     [CHAN_W-1:0] ack_chan
);

  import "DPI-C" function void lao_acq_hook_capture(input longint time_at);
  import "DPI-C" function void lao_acq_hook_result(input int chan, input int tag);
  import "DPI-C" function void lao_acq_hook_ack(input int chan);

  always @(posedge clk) begin
    if (rst_n) begin
      if (capture_start) lao_acq_hook_capture(longint'(capture_time));
      if (res_valid && res_ready) lao_acq_hook_result(int'(res.chan), int'(res.tag));
      if (ack_valid) lao_acq_hook_ack(int'(ack_chan));
    end
  end

endmodule

bind lao_acq lao_acq_hook u_acq_hook (
    .clk          (clk),
    .rst_n        (rst_n),
    .capture_start(capture_start),
    .capture_time (capture_time),
    .res_valid    (ctl.res_valid),
    .res_ready    (ctl.res_ready),
    .res          (ctl.res),
    .ack_valid    (ctl.ack_valid),
    .ack_chan     (ctl.ack_chan)
);
