[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang lao_pkg.sv lao_ram_1r1w.sv lao_fifo.sv lao_fv_peek.sv lao_fv_tracker.sv lao_fifo_fv.sv --top lao_fifo_fv -G DEPTH=4 -G WIDTH=1025 -D FIFO_RAM -D LAO_RAM_ARRAY
prep -top lao_fifo_fv

[files]
../../rtl/common/lao_pkg.sv
../../rtl/common/lao_ram_1r1w.sv
../../rtl/common/lao_fifo.sv
lao_fv_peek.sv
lao_fv_tracker.sv
lao_fifo_fv.sv
