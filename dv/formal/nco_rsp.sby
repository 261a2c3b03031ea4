[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang lao_pkg.sv lao_sample_if.sv lao_slot_if.sv lao_nco_ctl_if.sv lao_upd_if.sv lao_reset.sv lao_nco_pkg.sv lao_nco_seq.sv lao_nco_phase.sv lao_nco_tick.sv lao_nco_lane.sv lao_nco.sv lao_nco_fv.sv --top lao_nco_fv
prep -top lao_nco_fv

[files]
../../rtl/common/lao_pkg.sv
../../rtl/common/lao_sample_if.sv
../../rtl/common/lao_slot_if.sv
../../rtl/common/lao_nco_ctl_if.sv
../../rtl/common/lao_upd_if.sv
../../rtl/common/lao_reset.sv
../../rtl/nco/lao_nco_pkg.sv
../../rtl/nco/lao_nco_seq.sv
../../rtl/nco/lao_nco_phase.sv
../../rtl/nco/lao_nco_tick.sv
../../rtl/nco/lao_nco_lane.sv
../../rtl/nco/lao_nco.sv
lao_nco_fv.sv
