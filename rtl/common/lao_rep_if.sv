// Replicas for every tap of every engine, REP_LAT cycles after their tick.
interface lao_rep_if #(
  parameter int unsigned NUM_ENGINES = 8
);
  import lao_pkg::*;

  rep_t [NUM_ENGINES-1:0][NUM_TAPS_MAX-1:0] replica;

  modport rep(output replica);
  modport corr(input replica);
  modport mon(input replica);
endinterface
