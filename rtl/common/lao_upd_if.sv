// Loop updates from the loop processor to the NCO unit.
interface lao_upd_if;
  import lao_pkg::*;

  logic valid;
  upd_t upd;

  modport src(output valid, output upd);
  modport dst(input valid, input upd);
  modport mon(input valid, input upd);
endinterface
