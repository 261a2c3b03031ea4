-F common/common.f
-F intake/intake.f
-F nco/nco.f
-F rep/rep.f
-F corr/corr.f
-F trk/trk.f
-F acq/acq.f
-F ctl/ctl.f
top/lao_top.sv
