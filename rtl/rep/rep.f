lao_rep_engine.sv
lao_rep_axi.sv
lao_rep.sv
