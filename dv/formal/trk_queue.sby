[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang lao_pkg.sv lao_ram_1r1w.sv lao_trk_queue.sv lao_fv_peek.sv lao_fv_tracker.sv lao_trk_queue_fv.sv --top lao_trk_queue_fv -G DEPTH=4 -D LAO_RAM_ARRAY
prep -top lao_trk_queue_fv

[files]
../../rtl/common/lao_pkg.sv
../../rtl/common/lao_ram_1r1w.sv
../../rtl/trk/lao_trk_queue.sv
lao_fv_peek.sv
lao_fv_tracker.sv
lao_trk_queue_fv.sv
