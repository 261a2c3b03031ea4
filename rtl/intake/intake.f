lao_intake_dc.sv
lao_intake_hist.sv
lao_intake.sv
