lao_nco_pkg.sv
lao_nco_seq.sv
lao_nco_phase.sv
lao_nco_tick.sv
lao_nco_lane.sv
lao_nco.sv
