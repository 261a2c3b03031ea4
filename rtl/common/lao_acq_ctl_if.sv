// Acquisition requests, cancels and results between control and the acquisition engine.
interface lao_acq_ctl_if;
  import lao_pkg::*;

  logic              req_valid;
  logic              req_ready;
  acq_req_t          req;
  logic              cancel_valid;
  logic              cancel_ready;
  logic [CHAN_W-1:0] cancel_chan;
  logic [TAG_W-1:0]  cancel_tag;
  logic              ack_valid;      // cancel done, target code memory released
  logic [CHAN_W-1:0] ack_chan;
  logic              res_valid;
  logic              res_ready;
  acq_res_t          res;
  logic              busy;

  modport ctl(output req_valid, output req, input req_ready, output cancel_valid, output cancel_chan,
              output cancel_tag, input cancel_ready, input ack_valid, input ack_chan,
              input res_valid, input res, output res_ready, input busy);
  modport acq(input req_valid, input req, output req_ready, input cancel_valid, input cancel_chan,
              input cancel_tag, output cancel_ready, output ack_valid, output ack_chan,
              output res_valid, output res, input res_ready, output busy);
  modport mon(input req_valid, input req, input req_ready, input cancel_valid, input cancel_chan,
              input cancel_tag, input cancel_ready, input ack_valid, input ack_chan,
              input res_valid, input res, input res_ready, input busy);
endinterface
