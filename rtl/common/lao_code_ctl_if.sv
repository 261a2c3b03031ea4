// Code memory ownership between control and the code loader.
interface lao_code_ctl_if;
  import lao_pkg::*;

  logic [MAX_CHANNELS-1:0] code_idle;  // channel may take code writes
  logic [MAX_CHANNELS-1:0] code_busy;  // a write burst into the channel is in progress

  modport ctl(output code_idle, input code_busy);
  modport rep(input code_idle, output code_busy);
  modport mon(input code_idle, input code_busy);
endinterface
