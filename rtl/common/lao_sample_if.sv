// Issued-sample handshake from the intake FIFO to the slot sequencer.
interface lao_sample_if;
  import lao_pkg::*;

  logic valid;  // FIFO holds a sample
  logic pop;    // sequencer takes the head sample this cycle
  smp_t smp;
  logic meas;   // head sample is the measurement sample
  logic tload;  // head sample takes the loaded receiver time

  modport src(output valid, output smp, output meas, output tload, input pop);
  modport dst(input valid, input smp, input meas, input tload, output pop);
  modport mon(input valid, input smp, input meas, input tload, input pop);
endinterface
