// Sample hop between two units of the front end, one sample at most every three cycles.
interface lao_ifm_stream_if;
  import lao_ifm_pkg::*;

  logic    valid;
  sample_t data;
  tags_t   tags;
  logic    engaged;     // notch cascade: the stage that sent the sample is engaged after it
  logic    reset_down;  // notch cascade: later stages reset with this sample

  modport src(output valid, output data, output tags, output engaged, output reset_down);
  modport dst(input valid, input data, input tags, input engaged, input reset_down);
  modport mon(input valid, input data, input tags, input engaged, input reset_down);
endinterface
