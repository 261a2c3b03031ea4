`verilator_config

// Without the acquisition engine both of its interfaces stay in place for the ports of control and
// the code store, with the engine's side held idle, so the signals that only the engine reads or
// only the engine drives are unused in this build.
lint_off -rule UNUSEDSIGNAL -file "*/lao_acq_ctl_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/lao_acq_code_if.sv"
