// Dump stream from the correlator arbiter to the loop queue and the record path.
interface lao_dump_if;
  import lao_pkg::*;

  logic  valid;
  logic  ready;  // record path; the loop queue takes every transfer
  dump_t dump;

  modport src(output valid, output dump, input ready);
  modport rec(input valid, input dump, output ready);
  modport loop(input valid, input dump, input ready);
  modport mon(input valid, input dump, input ready);
endinterface
