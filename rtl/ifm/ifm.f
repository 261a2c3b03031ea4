lao_ifm_pkg.sv
../common/lao_reset.sv
../common/lao_axil_if.sv
lao_ifm_stream_if.sv
lao_ifm_regs.sv
lao_ifm_in.sv
lao_ifm_notch.sv
lao_ifm_blank.sv
lao_ifm_out.sv
lao_ifm_top.sv
