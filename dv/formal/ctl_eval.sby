[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang lao_pkg.sv lao_ctl_pkg.sv lao_ctl_check_free.sv lao_ctl_pick.sv lao_ctl_chan.sv lao_ctl_eval.sv lao_ctl_eval_fv.sv --top lao_ctl_eval_fv -G NUM_CH=2
prep -top lao_ctl_eval_fv

[files]
../../rtl/common/lao_pkg.sv
../../rtl/ctl/lao_ctl_pkg.sv
lao_ctl_check_free.sv
../../rtl/ctl/lao_ctl_pick.sv
../../rtl/ctl/lao_ctl_chan.sv
../../rtl/ctl/lao_ctl_eval.sv
lao_ctl_eval_fv.sv
