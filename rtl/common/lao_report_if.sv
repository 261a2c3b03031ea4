// Loop processor reports and symbols to the control unit, taken in the cycle they are valid.
interface lao_report_if;
  import lao_pkg::*;

  logic    rpt_valid;
  report_t rpt;
  logic    sym_valid;
  symbol_t sym;

  modport src(output rpt_valid, output rpt, output sym_valid, output sym);
  modport dst(input rpt_valid, input rpt, input sym_valid, input sym);
  modport mon(input rpt_valid, input rpt, input sym_valid, input sym);
endinterface
