lao_ctl_pkg.sv
lao_ctl_regs.sv
lao_ctl_cmdq.sv
lao_ctl_check.sv
lao_ctl_pick.sv
lao_ctl_chan.sv
lao_ctl_eval.sv
lao_ctl_loop.sv
lao_ctl_rec.sv
lao_ctl_ofifo.sv
lao_ctl.sv
