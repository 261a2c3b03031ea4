`verilator_config

// A unit linted on its own has nothing on the far side of its interfaces, so interface signals look
// undriven or unused. The whole-design lint does not read this file.
lint_off -rule UNDRIVEN -file "*/lao_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/lao_*_if.sv"
