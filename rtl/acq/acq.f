lao_acq_pkg.sv
lao_acq_mul.sv
lao_acq_hb.sv
lao_acq_front.sv
lao_acq_snap.sv
lao_acq_replay.sv
lao_acq_grid.sv
lao_acq_top16.sv
lao_acq_pipe.sv
lao_acq_rtnco.sv
lao_acq_check.sv
lao_acq_search.sv
lao_acq.sv
