[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 410
reach: mode bmc
reach: depth 240
reach: expect fail

[engines]
bmc: abc bmc3
reach: abc bmc3

[script]
bmc: read_slang lao_pkg.sv lao_trk_pkg.sv lao_trk_add.sv lao_trk_cordic.sv lao_trk_div.sv lao_trk_mul.sv lao_trk_sync.sv lao_trk_ops.sv lao_trk_lock.sv lao_trk_disc.sv lao_trk_filt.sv lao_trk_load.sv lao_trk_core.sv lao_trk_bound_fv.sv --top lao_trk_bound_fv -G NUM_CHANNELS=2
reach: read_slang -D REACH_AS_FAILURE lao_pkg.sv lao_trk_pkg.sv lao_trk_add.sv lao_trk_cordic.sv lao_trk_div.sv lao_trk_mul.sv lao_trk_sync.sv lao_trk_ops.sv lao_trk_lock.sv lao_trk_disc.sv lao_trk_filt.sv lao_trk_load.sv lao_trk_core.sv lao_trk_bound_fv.sv --top lao_trk_bound_fv -G NUM_CHANNELS=2
prep -top lao_trk_bound_fv
flatten
# The results of the arithmetic that steer the report count are left free, so the bound holds for
# any data, and the logic outside the cone of the properties is removed.
cutpoint w:u_core.side_fire w:u_core.u_lock.lock_now w:u_core.sync_found
memory_map
opt -fast
splitcells
splitnets
opt_clean
select -set keep t:$check %ci*
delete @keep %n
opt_clean

[files]
../../rtl/common/lao_pkg.sv
../../rtl/trk/lao_trk_pkg.sv
../../rtl/trk/lao_trk_add.sv
../../rtl/trk/lao_trk_cordic.sv
../../rtl/trk/lao_trk_div.sv
../../rtl/trk/lao_trk_mul.sv
../../rtl/trk/lao_trk_sync.sv
../../rtl/trk/lao_trk_ops.sv
../../rtl/trk/lao_trk_lock.sv
../../rtl/trk/lao_trk_disc.sv
../../rtl/trk/lao_trk_filt.sv
../../rtl/trk/lao_trk_load.sv
../../rtl/trk/lao_trk_core.sv
lao_trk_bound_fv.sv
