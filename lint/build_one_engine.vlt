`verilator_config

// The code ownership vectors are sized for the largest build, and a one-engine build drives and
// reads only its three channels.
lint_off -rule UNUSEDSIGNAL -file "*/lao_code_ctl_if.sv"
