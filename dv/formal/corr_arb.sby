[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang lao_pkg.sv lao_corr_arb.sv lao_corr_arb_fv.sv --top lao_corr_arb_fv -G NUM_BUFFERS=3
prep -top lao_corr_arb_fv

[files]
../../rtl/common/lao_pkg.sv
../../rtl/corr/lao_corr_arb.sv
lao_corr_arb_fv.sv
