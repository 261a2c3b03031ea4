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
read_slang lao_pkg.sv lao_sample_if.sv lao_nco_pkg.sv lao_nco_seq.sv lao_nco_seq_fv.sv --top lao_nco_seq_fv
prep -top lao_nco_seq_fv

[files]
../../rtl/common/lao_pkg.sv
../../rtl/common/lao_sample_if.sv
../../rtl/nco/lao_nco_pkg.sv
../../rtl/nco/lao_nco_seq.sv
lao_nco_seq_fv.sv
