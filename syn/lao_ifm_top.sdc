# Units are picoseconds, as in the ASAP7 libraries.
set clk_period 2778.0

create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# The front end sits between the ADC interface and the receiver, both on the same clock, and the
# register port comes from the same interconnect as the tracking block's. Every port gets that
# block's budget, 1.1 ns for the far side, against a virtual clock that the layout flow aligns with
# the clock tree.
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
# None. rst_n drives only the first register of each unit's reset stages, and the ports close from
# those stages, so it is timed against the port budgets like any other data input.
