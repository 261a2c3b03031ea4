lao_trk_pkg.sv
lao_trk_add.sv
lao_trk_cordic.sv
lao_trk_div.sv
lao_trk_mul.sv
lao_trk_sync.sv
lao_trk_ops.sv
lao_trk_lock.sv
lao_trk_disc.sv
lao_trk_filt.sv
lao_trk_load.sv
lao_trk_queue.sv
lao_trk_core.sv
lao_trk.sv
