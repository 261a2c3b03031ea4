# SYNTHESIS, LAYOUT AND EQUIVALENCE
# Included by the top Makefile. Nothing here runs in the per-landing CI.
include $(ROOT)/tools/flow.mk
include $(ROOT)/syn/ram_macros.mk

SYN_ROOT  := $(ROOT)/syn
SYN_BUILD := $(BUILD)/syn
PNR_BUILD := $(BUILD)/pnr
SYN_SDC   := $(SYN_ROOT)/lao_top.sdc

# LIBRARIES
# Slow corner, regular threshold. The macro library comes last because the first file sets the units.
ASAP7_DIR     ?= $(FLOW_HOME)/platforms/asap7
SYN_CELL_LIBS := $(addprefix $(ASAP7_DIR)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS := $(foreach macro,$(RAM_MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
SYN_LIBS       := $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
SYN_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Functional models of the cells, and our own models of the macros, for gate-level simulation
GATE_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) -F $(ROOT)/dv/macros/macros.f

SYN_UNITS ?= intake nco rep corr trk acq ctl

# BLOCKS
# A block is a unit on its own (top lao_UNIT) or one of the builds below (top lao_top). The reduced
# build is the whole design at one engine without acquisition, small enough for layout. Its BUILD
# register reads one engine, all taps, three channels and version 0x0100.
BLOCK_LISTS_reduced  := $(RTL_DIR)/builds/one_engine.f
BLOCK_PARAMS_reduced := ACQ_EN=0
BLOCK_BUILD_reduced  := 01000361
BLOCK_LISTS_default  := $(RTL_DIR)/builds/default.f

# The NCO, replica, correlator and control units exceed 40,000 cells at eight engines, so their
# blocks are built and laid out with one engine. The loop unit is built with one engine too,
# although its datapath does not shrink with the engines and it stays near 57,000 cells.
BLOCK_PARAMS_nco  := NUM_ENGINES=1
BLOCK_PARAMS_rep  := NUM_ENGINES=1
BLOCK_PARAMS_corr := NUM_ENGINES=1
BLOCK_PARAMS_trk  := NUM_ENGINES=1
BLOCK_PARAMS_ctl  := NUM_ENGINES=1

# Every block is synthesized and laid out with the constraints of its own IP, the tracking block's
# unless BLOCK_SDC_<block> names another.

# The command queue of control is a small block with a tiled RAM of six register file macros, laid
# out alone to check that the macros place and route.
BLOCK_TOP_cmdq   := lao_ctl_cmdq
BLOCK_LISTS_cmdq := $(RTL_DIR)/common/common.f $(RTL_DIR)/ctl/ctl.f

block_top    = $(or $(BLOCK_TOP_$(1)),$(if $(BLOCK_LISTS_$(1)),lao_top,lao_$(1)))
block_lists  = $(or $(BLOCK_LISTS_$(1)),$(RTL_DIR)/common/common.f $(RTL_DIR)/$(1)/$(1).f)
block_params = $(BLOCK_PARAMS_$(1))
block_sdc    = $(or $(BLOCK_SDC_$(1)),$(SYN_SDC))

.PHONY: synth synth-units pnr equiv gate-sim gate-sim-intake gate-sim-reduced figures

# SYNTHESIS
synth: synth-default

synth-%:
	@$(foreach list,$(call block_lists,$*),[ -f $(list) ] || { echo "$(list) is missing"; exit 1; };)
	@echo "synthesis of $* ($(call block_top,$*))"
	@$(call syn_run,$(SYN_BUILD)/$*,$(call block_top,$*),$(call block_lists,$*),$(call block_params,$*),$(SYN_LIBS),$(SYN_DONT_USE),$(call block_sdc,$*))
	@$(call syn_figures,$(SYN_BUILD)/$*,$(RAM_MACROS)) | tee $(SYN_BUILD)/$*/figures.txt
	@head -n 10 $(SYN_BUILD)/$*/setup_ends.txt

# Each unit is built on its own at full size (eight engines) with the top-level constraints, in
# full-UNIT beside the one-engine build that layout takes, and its figures are collected in
# summary.txt.
synth-full-%:
	@echo "synthesis of $* at full size"
	@$(call syn_run,$(SYN_BUILD)/full-$*,lao_$*,$(RTL_DIR)/common/common.f $(RTL_DIR)/$*/$*.f,,$(SYN_LIBS),$(SYN_DONT_USE),$(SYN_SDC))
	@$(call syn_figures,$(SYN_BUILD)/full-$*,$(RAM_MACROS)) | tee $(SYN_BUILD)/full-$*/figures.txt
	@head -n 10 $(SYN_BUILD)/full-$*/setup_ends.txt

synth-units: $(addprefix synth-full-,$(SYN_UNITS))
	@{ printf '%-8s %s\n' unit figures; \
	   for unit in $(SYN_UNITS); do printf '%-8s %s\n' $$unit "$$(cat $(SYN_BUILD)/full-$$unit/figures.txt)"; done; \
	 } | tee $(SYN_BUILD)/summary.txt

# LAYOUT
# PNR_BLOCKS are laid out from their synthesized netlists, to the final report at both corners,
# PNR_JOBS of them side by side. A layout of a large block takes up to 9 GB. pnr_check(SIGNOFF_FILE)
# prints the figures of signoff.tcl and fails on a negative slack at either corner, a corner with no
# timed path, an unrouted net, a violation left by the router, a finding of the constraint check or
# a port without both a minimum and a maximum delay. A missing figure fails too.
# Every unit of the tracking block is laid out on its own (the units above 40,000 cells with one
# engine, the acquisition engine at full size), with the command queue of control and the reduced
# build; the front end is laid out whole in both builds.
PNR_BLOCKS ?= intake nco rep corr trk acq ctl cmdq reduced $(IFM_BLOCKS)
PNR_JOBS   ?= 2

# The stock flow's Makefile is read with the rules of flow_rules.mk after it.
PNR_RULES := $(SYN_ROOT)/flow_rules.mk

# The synthesized netlists that run from unknown values in make pnr, of the blocks it lays out.
PNR_GATE_SIMS = $(addprefix gate-sim-,$(filter intake reduced $(IFM_BLOCKS),$(PNR_BLOCKS)))

pnr_check = (cat $(1) && awk '{ seen[$$1] = 1 } \
    /_slack_/ && ($$2 < 0 || $$2 >= 1e20) { bad = bad " " $$1 } \
    /^(unrouted_nets|route_drc|constraint_findings|ports_without_min_max) / && $$2 != "0" { bad = bad " " $$1 } \
    END { n = split("setup_slack_WC hold_slack_WC setup_slack_BC hold_slack_BC unrouted_nets route_drc " \
                    "constraint_findings ports_without_min_max", need, " "); \
          for (i = 1; i <= n; i++) if (!(need[i] in seen)) bad = bad " missing:" need[i]; \
          if (bad != "") { print "layout fails:" bad > "/dev/stderr"; exit 1 } }' $(1))

pnr_results = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base
pnr_reports = $(PNR_BUILD)/$(1)/reports/asap7/$(1)/base

# make pnr is the release check: each block is synthesized, laid out and checked, and its routed
# netlist is proved equal to the RTL (pnr-signoff-<block>); then the synthesized netlists of the
# intake unit, the reduced build and both front end builds run from unknown values. Every step runs
# even when an earlier one failed, and any failure fails the target.
pnr:
	@status=0; \
	 $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-signoff-,$(PNR_BLOCKS)) || status=1; \
	 $(MAKE) --no-print-directory -k $(PNR_GATE_SIMS) || status=1; \
	 [ $$status -eq 0 ] || { echo "make pnr failed, see the messages above" >&2; exit 1; }

pnr-signoff-%: pnr-%
	@$(MAKE) --no-print-directory equiv-pnr-$*

pnr-%: synth-%
	@echo "layout of $*"
	@rm -rf $(PNR_BUILD)/$*
	@$(call pnr_run,$(PNR_BUILD)/$*,$(SYN_ROOT)/config.mk,$(SYN_BUILD)/$*/netlist.v,finish,\
	  PNR_TOP=$(call block_top,$*) PNR_NAME=$* PNR_SYN_DIR=$(SYN_ROOT) PNR_SDC=$(call block_sdc,$*) \
	  $(call pnr_block_flags,$*))
	@$(call pnr_check,$(call pnr_reports,$*)/signoff.txt)

# EQUIVALENCE
# Both netlists are proved against the RTL with the stages of the synthesis run as hints, which the
# checker uses to guide its search and does not trust. Without them the routed ctl and acq netlists
# were still open after 1,550 s and 2,390 s. Neither target builds what it checks.
equiv:
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix equiv-synth-,$(PNR_BLOCKS)) \
	  $(addprefix equiv-pnr-,$(PNR_BLOCKS))

equiv-synth-%:
	@echo "equivalence of the synthesized $* netlist"
	@$(call eq_job,$(SYN_BUILD)/$*/eq,$(call block_top,$*),$(SYN_BUILD)/$*/reference.v,$(SYN_BUILD)/$*/netlist.v,$(SYN_LIBS),$(SYN_BUILD)/$*/stages)
	@$(call eq_run,$(SYN_BUILD)/$*/eq)

equiv-pnr-%:
	@echo "equivalence of the routed $* netlist"
	@$(call eq_job,$(PNR_BUILD)/$*/eq,$(call block_top,$*),$(SYN_BUILD)/$*/reference.v,$(call pnr_results,$*)/6_final.v,$(SYN_LIBS),$(SYN_BUILD)/$*/stages)
	@$(call eq_run,$(PNR_BUILD)/$*/eq)

# GATE-LEVEL SIMULATION
# The synthesized netlists of the laid-out blocks start from unknown values. The intake netlist runs
# beside its RTL under a renamed top; the top-level netlist is checked against the register map.
gate-sim: gate-sim-intake gate-sim-reduced

gate-sim-intake:
	@mkdir -p $(SYN_BUILD)/gate-intake
	@sed 's/^module lao_intake(/module lao_intake_gates(/' $(SYN_BUILD)/intake/netlist.v \
	  > $(SYN_BUILD)/gate-intake/lao_intake_gates.v
	@$(call sim_gates,$(SYN_BUILD)/gate-intake,-F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/intake/intake.f \
	  $(SYN_BUILD)/gate-intake/lao_intake_gates.v $(GATE_MODELS) $(ROOT)/dv/gate/tb_gate_intake.sv,tb_gate_intake,1)
	@grep -q '^PASS' $(SYN_BUILD)/gate-intake/sim_1.log

gate-sim-reduced:
	@$(call sim_gates,$(SYN_BUILD)/gate-reduced,$(SYN_BUILD)/reduced/netlist.v $(GATE_MODELS) \
	  $(ROOT)/dv/gate/tb_gate_top.sv +build=$(BLOCK_BUILD_reduced),tb_gate_top,1)
	@grep -q '^PASS' $(SYN_BUILD)/gate-reduced/sim_1.log

# FIGURES
# The README tables of synthesis (the full-size units, the default build and the reduced build) and
# of layout and equivalence. A missing report or figure fails.
figures:
	@python3 $(SYN_ROOT)/figures.py $(BUILD) --synth $(addprefix full-,$(SYN_UNITS)) default reduced \
	  --layout $(PNR_BLOCKS)
include $(SYN_ROOT)/ifm.mk
