lao_pkg.sv
lao_acq_code_if.sv
lao_acq_ctl_if.sv
lao_axi_if.sv
lao_axil_if.sv
lao_axis_if.sv
lao_code_ctl_if.sv
lao_dump_if.sv
lao_intake_csr_if.sv
lao_loop_cfg_if.sv
lao_nco_ctl_if.sv
lao_rep_if.sv
lao_report_if.sv
lao_sample_if.sv
lao_sec_rd_if.sv
lao_slot_if.sv
lao_upd_if.sv
lao_reset.sv
lao_ram_pkg.sv
lao_ram_sp_tiles.sv
lao_ram_sp.sv
lao_ram_1r1w_tiles.sv
lao_ram_1r1w.sv
lao_fifo.sv
