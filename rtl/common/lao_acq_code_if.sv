// Acquisition reads of a target channel's code memory, answered in order.
interface lao_acq_code_if;
  import lao_pkg::*;

  logic              req_valid;
  logic              req_ready;
  logic [CHAN_W-1:0] req_chan;
  logic [1:0]        req_code;   // code number
  logic              req_sec;    // secondary code word instead of primary
  logic [7:0]        req_word;   // 64-chip word index
  logic              rsp_valid;
  logic [63:0]       rsp_data;   // bit n is chip 64 x word + n

  modport acq(output req_valid, output req_chan, output req_code, output req_sec, output req_word,
              input req_ready, input rsp_valid, input rsp_data);
  modport rep(input req_valid, input req_chan, input req_code, input req_sec, input req_word,
              output req_ready, output rsp_valid, output rsp_data);
  modport mon(input req_valid, input req_chan, input req_code, input req_sec, input req_word,
              input req_ready, input rsp_valid, input rsp_data);
endinterface
