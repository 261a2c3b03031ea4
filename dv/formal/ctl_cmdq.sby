[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang lao_pkg.sv lao_ram_1r1w.sv lao_ctl_pkg.sv lao_ctl_cmdq.sv lao_fv_peek.sv lao_fv_tracker.sv lao_ctl_cmdq_fv.sv --top lao_ctl_cmdq_fv -G NUM_CH=3 -D LAO_RAM_ARRAY
prep -top lao_ctl_cmdq_fv

[files]
../../rtl/common/lao_pkg.sv
../../rtl/common/lao_ram_1r1w.sv
../../rtl/ctl/lao_ctl_pkg.sv
../../rtl/ctl/lao_ctl_cmdq.sv
lao_fv_peek.sv
lao_fv_tracker.sv
lao_ctl_cmdq_fv.sv
