`verilator_config

// A unit linted on its own has nothing on the far side of its interfaces, so interface signals look
// undriven or unused. The whole-design lint does not read this file.
lint_off -rule UNDRIVEN -file "*/lao_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/lao_*_if.sv"

// The read latency constant is declared with the secondary-code interface and used only by the
// code store, which a loop processor lint alone does not read.
lint_off -rule UNUSEDPARAM -file "*/lao_sec_rd_if.sv" -match "*SEC_RD_LAT*"
