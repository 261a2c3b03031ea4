// Issued-sample handshake from the intake FIFO to the slot sequencer.
interface lao_sample_if;
  import lao_pkg::*;

  logic valid;  // FIFO holds a sample
  logic ready;  // sequencer takes the head sample in a cycle with valid
  smp_t smp;
  logic meas;   // head sample is the measurement sample
  logic tload;  // head sample takes the loaded receiver time

  modport src(output valid, output smp, output meas, output tload, input ready);
  modport dst(input valid, input smp, input meas, input tload, output ready);
  modport mon(input valid, input smp, input meas, input tload, input ready);
endinterface
