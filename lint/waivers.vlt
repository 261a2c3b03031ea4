`verilator_config

// The package holds constants for every unit, and a build or a unit lint uses only some of them.
lint_off -rule UNUSEDPARAM -file "*lao_pkg.sv"

// The estimate update cannot leave the 24-bit range, so the top bit of the sum is never needed.
lint_off -rule UNUSEDSIGNAL -file "*lao_intake_dc.sv" -match "*dc_sum*"

// The intake takes fullness from in_ready. The FIFO count stays on a named net for the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*lao_intake.sv" -match "*fifo_count*"

// Unit ports are named after the interface type's own payload signal (upd, slot, dump), which the
// interface declares too. The names match the top-level connections, so the shadowing is accepted.
lint_off -rule VARHIDDEN -file "*/lao_*_if.sv"

// Registers are word aligned and byte lanes come from the write strobes, so the two low address
// bits of the register port are not decoded.
lint_off -rule UNUSEDSIGNAL -file "*/lao_axil_if.sv" -match "*addr*"

// Control raises the overrun sticky bit and interrupt on every change of the overrun counter, so
// the intake's own sticky flag only feeds the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*/lao_intake_csr_if.sv" -match "*'overrun'*"

// Measurement records take the running bit latched with the measurement sample, so the live
// running vector of the NCO unit is not read by control.
lint_off -rule UNUSEDSIGNAL -file "*/lao_nco_ctl_if.sv" -match "*'running'*"

// The dump buffer write strobes are read only by the bound checker that counts dumps.
lint_off -rule UNUSEDSIGNAL -file "*lao_corr.sv" -match "*buf_write*"

// The RAM macro table is read only by units whose arrays pass the flop limit.
lint_off -rule UNUSEDPARAM -file "*lao_ram_pkg.sv"

// The macro pin lists are empty boxes that stand in for the PDK's RAM macros.
lint_off -rule UNUSEDSIGNAL -file "*macros/fake*"
lint_off -rule UNDRIVEN -file "*macros/fake*"

// Units without a handshake output leave the port-open gate of their reset register unconnected.
lint_off -rule PINCONNECTEMPTY -file "*/lao_intake.sv" -match "*'port_open'*"
lint_off -rule PINCONNECTEMPTY -file "*/lao_trk.sv" -match "*'port_open'*"
lint_off -rule PINCONNECTEMPTY -file "*/lao_corr.sv" -match "*'port_open'*"

// The front end's package holds the widths and latencies of every unit and the bound checkers, and
// its reset settings take the stage count as a plain integer.
lint_off -rule UNUSEDPARAM -file "*lao_ifm_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*lao_ifm_pkg.sv" -match "*num_notch*"

// The blanker and the output stage take no cascade flags from the hop before them.
lint_off -rule UNUSEDSIGNAL -file "*/lao_ifm_stream_if.sv" -match "*'engaged'*"
lint_off -rule UNUSEDSIGNAL -file "*/lao_ifm_stream_if.sv" -match "*'reset_down'*"

// Only the front end's register file has handshake outputs to gate.
lint_off -rule PINCONNECTEMPTY -file "*/lao_ifm_in.sv" -match "*'port_open'*"
lint_off -rule PINCONNECTEMPTY -file "*/lao_ifm_notch.sv" -match "*'port_open'*"
lint_off -rule PINCONNECTEMPTY -file "*/lao_ifm_blank.sv" -match "*'port_open'*"
lint_off -rule PINCONNECTEMPTY -file "*/lao_ifm_out.sv" -match "*'port_open'*"
