// Committed loop settings of one channel, read by the loop processor.
interface lao_loop_cfg_if;
  import lao_pkg::*;

  logic [CHAN_W-1:0] rd_chan;
  loop_cfg_t         rd_data;   // one cycle after rd_chan

  modport ctl(input rd_chan, output rd_data);
  modport trk(output rd_chan, input rd_data);
endinterface
