# INTERFERENCE MITIGATION FRONT END
# Included by syn.mk. The front end is built alone at the tracking block's clock, and its synthesis
# and layout read its own constraints file. ifm is the default build (four stages, look-ahead 128)
# and ifm_min the smallest (one stage, look-ahead 16).
IFM_SDC := $(SYN_ROOT)/lao_ifm_top.sdc

BLOCK_TOP_ifm        := lao_ifm_top
BLOCK_LISTS_ifm      := $(RTL_DIR)/ifm/builds/ifm_default.f
BLOCK_PARAMS_ifm     := NUM_NOTCH=4 LOOKAHEAD=128
BLOCK_SDC_ifm        := $(IFM_SDC)
BLOCK_TOP_ifm_min    := lao_ifm_top
BLOCK_LISTS_ifm_min  := $(RTL_DIR)/ifm/builds/ifm_min.f
BLOCK_PARAMS_ifm_min := NUM_NOTCH=1 LOOKAHEAD=16
BLOCK_SDC_ifm_min    := $(IFM_SDC)

IFM_BLOCKS := ifm ifm_min

# GATE-LEVEL SIMULATION
# The synthesized netlist of each build starts from unknown values, streams past its fill and is
# checked for known outputs, zero fill samples and every mark, against the build's BUILD register.
IFM_GATE_ARGS_ifm     := +lookahead=128 +build=01008004
IFM_GATE_ARGS_ifm_min := +lookahead=16 +build=01001001

.PHONY: $(addprefix gate-sim-,$(IFM_BLOCKS))

$(addprefix gate-sim-,$(IFM_BLOCKS)): gate-sim-%:
	@[ -f $(SYN_BUILD)/$*/netlist.v ] || { echo "$(SYN_BUILD)/$*/netlist.v is missing, run make synth-$*"; exit 1; }
	@$(call sim_gates,$(SYN_BUILD)/gate-$*,$(SYN_BUILD)/$*/netlist.v $(GATE_MODELS) \
	  $(ROOT)/dv/ifm/gate/tb_gate_ifm.sv $(IFM_GATE_ARGS_$*),tb_gate_ifm,1)
	@grep -q '^PASS' $(SYN_BUILD)/gate-$*/sim_1.log
