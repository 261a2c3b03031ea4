lao_nco_seq.sv
lao_nco_lane.sv
lao_nco.sv
