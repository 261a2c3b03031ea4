// Secondary code reads by the loop processor, answered SEC_RD_LAT cycles later.
interface lao_sec_rd_if;
  import lao_pkg::*;

  localparam int unsigned SEC_RD_LAT = 2;

  logic              req_valid;
  logic [CHAN_W-1:0] req_chan;
  logic [1:0]        req_code;
  logic              rsp_valid;
  logic [127:0]      rsp_data;   // bit n is secondary chip n

  modport trk(output req_valid, output req_chan, output req_code, input rsp_valid, input rsp_data);
  modport rep(input req_valid, input req_chan, input req_code, output rsp_valid, output rsp_data);
  modport mon(input req_valid, input req_chan, input req_code, input rsp_valid, input rsp_data);
endinterface
