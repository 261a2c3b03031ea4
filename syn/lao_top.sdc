# Units are picoseconds, as in the ASAP7 libraries.
set clk_period 2778.0

create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# Every port is synchronous to clk. The budgets give the far side 40 percent of the cycle.
# The delays are given against a virtual copy of clk, which the layout flow aligns with the arrival
# of the clock tree at the registers. The neighbours sit on a tree like this one, so without it the
# insertion delay (about 0.5 ns on large blocks) would show up as hold violations at every input
# and as setup violations at every output.
create_clock -name clk_io -period $clk_period
set_clock_uncertainty 50.0 [get_clocks {clk clk_io}]

set clk_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -clock clk_io -max 1100.0 $data_inputs
set_input_delay -clock clk_io -min 50.0 $data_inputs
set_output_delay -clock clk_io -max 1100.0 [all_outputs]
set_output_delay -clock clk_io -min 50.0 [all_outputs]

set_load 2.0 [all_outputs]

# EXCEPTIONS
# None. rst_n drives only the first register of each unit's reset stages and is timed against the
# port budgets like any other data input.
