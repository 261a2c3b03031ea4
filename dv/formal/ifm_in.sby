[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang lao_reset.sv lao_ifm_pkg.sv lao_ifm_stream_if.sv lao_ifm_in.sv lao_ifm_in_fv.sv --top lao_ifm_in_fv
prep -top lao_ifm_in_fv

[files]
../../rtl/common/lao_reset.sv
../../rtl/ifm/lao_ifm_pkg.sv
../../rtl/ifm/lao_ifm_stream_if.sv
../../rtl/ifm/lao_ifm_in.sv
lao_ifm_in_fv.sv
