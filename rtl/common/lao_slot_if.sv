// Slot cycle bus from the NCO unit to the replica, correlator and acquisition units.
interface lao_slot_if #(
  parameter int unsigned NUM_ENGINES = 8
);
  import lao_pkg::*;

  slot_t                         slot;
  tick_t    [NUM_ENGINES-1:0]    tick;
  rep_cfg_t [NUM_ENGINES-1:0]    cfg;   // valid with tick.cfg_load

  modport nco(output slot, output tick, output cfg);
  modport dst(input slot, input tick, input cfg);
  modport mon(input slot, input tick, input cfg);
endinterface
