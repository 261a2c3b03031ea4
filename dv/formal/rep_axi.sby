[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang lao_pkg.sv lao_axi_if.sv lao_rep_axi.sv lao_rep_axi_fv.sv --top lao_rep_axi_fv -G NUM_CH=2
prep -top lao_rep_axi_fv

[files]
../../rtl/common/lao_pkg.sv
../../rtl/common/lao_axi_if.sv
../../rtl/rep/lao_rep_axi.sv
lao_rep_axi_fv.sv
