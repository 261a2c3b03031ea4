[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 34

[engines]
smtbmc bitwuzla

[script]
read_slang lao_pkg.sv lao_trk_pkg.sv lao_trk_cordic.sv lao_trk_cordic_fv.sv --top lao_trk_cordic_fv
prep -top lao_trk_cordic_fv
memory_map
opt -fast

[files]
../../rtl/common/lao_pkg.sv
../../rtl/trk/lao_trk_pkg.sv
../../rtl/trk/lao_trk_cordic.sv
lao_trk_cordic_fv.sv
