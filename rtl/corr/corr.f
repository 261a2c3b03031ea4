lao_corr_engine.sv
lao_corr_arb.sv
lao_corr.sv
