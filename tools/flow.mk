# SYNTHESIS
# synth.tcl is run by gatesyn. Registers keep their polarity (set_design_rules -same_polarity in the
# script) so that the equivalence checker can pair them with the RTL.
TOOLS_DIR    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_SCRIPT   := $(TOOLS_DIR)/synth.tcl
SYN_THREADS  ?= 4
SYN_MEM_BITS ?= 65536

# syn_run(OUT_DIR,TOP,FILELISTS,PARAMS,LIBS,DONT_USE,SDC)
# FILELISTS are read as -F lists, PARAMS are NAME=VALUE. Writes OUT_DIR/netlist.v, reference.v, the
# stages for the equivalence checker and the reports, and fails on any error of the run. OUT_DIR is
# emptied first, so no netlist, report or proof of an earlier run is left in it.
syn_run = (rm -rf $(1) && mkdir -p $(1) && cd $(1) && \
  $(GATESYN) $(SYN_SCRIPT) top=$(2) out=$(1) sdc=$(7) threads=$(SYN_THREADS) \
    mem_max_bits=$(SYN_MEM_BITS) $(addprefix lib=,$(5)) $(foreach pattern,$(6),'dont_use=$(pattern)') \
    $(addprefix filelist=,$(3)) $(addprefix param=,$(4)) > $(1)/synth.log 2>&1 || \
  { grep -E 'ERROR' $(1)/synth.log | head -20; exit 1; })

# syn_figures(OUT_DIR,MACROS) prints cells, registers, the number of instances of the cells named in
# MACROS (from report_cell_usage), area, the worst slack of report_checks and the slack of FLOW-040,
# which times the netlist by gatesyn's estimate of the layout. A figure that is missing fails. So
# does FLOW-042, which says that one path missed the clock by far and the whole netlist was then
# built for a longer period.
syn_figures = (estimate=$$(sed -n -e 's/.*FLOW-040.* met with \([0-9.]*\) ps.*/\1/p' \
    -e 's/.*FLOW-040.* missed by \([0-9.]*\) ps.*/-\1/p' $(1)/synth.log) && \
  [ -n "$$estimate" ] || { echo "no FLOW-040 figure in $(1)/synth.log" >&2; exit 1; }; \
  if grep -q 'FLOW-042' $(1)/synth.log; then \
    echo "clock out of reach in $(1), see FLOW-042 in synth.log" >&2; exit 1; fi; \
  grep -q ' cells$$' $(1)/cells.txt || { echo "no cell total in $(1)/cells.txt" >&2; exit 1; }; \
  macros=$$(awk -v names="$(strip $(2))" \
    'BEGIN { n = split(names, list, " "); for (i = 1; i <= n; i++) want[list[i]] = 1 } \
     NF == 3 && ($$3 in want) { m += $$1 } END { print m + 0 }' $(1)/cells.txt) && \
  awk -v estimate="$$estimate" -v macros="$$macros" \
    '/^cells /{c=$$2} /^registers /{r=$$2} /^area /{a=$$2} /^worst slack /{s=$$3} \
    END { if (c == "" || r == "" || a == "" || s == "") { print "figures missing in $(1)/results.txt" > "/dev/stderr"; exit 1 } \
          printf "cells %s registers %s macros %s area %s slack %s estimate_slack %s\n", c, r, macros, a, s, estimate }' \
    $(1)/results.txt)

# LAYOUT
# laypnr runs the OpenROAD flow scripts in place of openroad. The synthesized netlist is handed in
# as SYNTH_NETLIST_FILES, so the flow's own synthesis step only copies it. The port delays of the
# SDC are on a virtual clock, and align_clocks.tcl has laypnr keep its latency equal to the arrival
# of the clock tree at the registers. The stock flow scripts do not call it, so it runs as the hook
# after floorplan.
LAYPNR_EXE ?= $(shell command -v $(LAYPNR))
PNR_CORES  ?= 3
PNR_FLAGS  ?= POST_FLOORPLAN_TCL=$(TOOLS_DIR)/align_clocks.tcl

# Block settings that use laypnr's own options, as PNR_FLAGS_<block>. No block has any at present.
# pnr_block_flags(BLOCK)
pnr_block_flags = $(PNR_FLAGS_$(1))

# pnr_run(WORK_DIR,CONFIG,NETLIST,TARGET,VARIABLES), VARIABLES as NAME=VALUE for the config
pnr_run = (mkdir -p $(1) && cd $(1) && \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile $(addprefix -f ,$(PNR_RULES)) DESIGN_CONFIG=$(2) WORK_HOME=$(1) \
    OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(3) $(PNR_FLAGS) $(5) $(4) \
    > $(1)/flow.log 2>&1 || { tail -30 $(1)/flow.log; exit 1; })

# EQUIVALENCE
# eqcheck refuses inputs in its working folder and paths through symbolic links, so it runs in the
# real path of RUN_DIR with every input copied one folder below. Only exit 0 is a proof.
EQ_BUDGET_S     ?= 1800
EQ_RESET_CYCLES ?= 4

# eq_job(RUN_DIR,TOP,REFERENCE,NETLIST,LIBS,STAGES) copies the inputs to RUN_DIR/in and writes
# RUN_DIR/job.yaml. STAGES may be empty. An x of the reference must hold for every value (golden_x
# free) unless its findings name x, undriven nets or case statements without a default. Then an x
# may take any value that serves, as it may in synthesis. Both designs are compared after rst_n has
# been held low for EQ_RESET_CYCLES clocks. Without the reset the synthesized reduced build stayed
# open, because the netlist may power up in states that the RTL never reaches.
EQ_X_FINDINGS := ^(x|undriven|full_case|parallel_case)[[:space:]]

eq_job = ([ -f $(basename $(3)).found ] || { echo "$(basename $(3)).found is missing" >&2; exit 1; }; \
  rm -rf $(1)/in && mkdir -p $(1)/in && \
  cp $(3) $(1)/in/reference.v && cp $(3).boxes $(1)/in/reference.v.boxes && \
  cp $(4) $(1)/in/netlist.v && \
  $(if $(6),cp -r $(6) $(1)/in/stages &&) \
  for lib in $(5); do case $$lib in *.gz) gzip -dc $$lib > $(1)/in/$$(basename $$lib .gz);; \
    *) cp $$lib $(1)/in/;; esac; done && \
  { echo "input_paths:"; \
    echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
    echo "  - ['in/netlist.v', 'in/reference.v.boxes']"; \
    echo "verilog_design1_top: '$(2)'"; \
    echo "verilog_design2_top: '$(2)'"; \
    printf "liberty_files: ["; sep=""; \
    for lib in $(5); do printf "%s'in/%s'" "$$sep" "$$(basename $$lib .gz)"; sep=", "; done; echo "]"; \
    echo "mode: replace"; \
    if grep -Eq '$(EQ_X_FINDINGS)' $(basename $(3)).found; then echo "golden_x: dont_care"; \
    else echo "golden_x: free"; fi; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk']"; \
    echo "reset: {rst_n: 0}"; \
    echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
    $(if $(6),echo "hints: ['in/stages']";) \
    echo "budget_wall_s: $(EQ_BUDGET_S)"; \
  } > $(1)/job.yaml)

# eq_run(RUN_DIR)
# RUN_DIR/result.txt holds "proved" or "not_proved EXIT" for the figures table.
eq_run = (cd $$(realpath $(1)) && rm -f result.txt && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
  status=$$?; tail -5 eqcheck.log; \
  if [ $$status -ne 0 ]; then echo "not_proved $$status" > result.txt; \
    echo "equivalence not proved in $(1) (exit $$status)" >&2; exit 1; fi; echo proved > result.txt)

# GATE-LEVEL SIMULATION
# sim_gates(BUILD_DIR,ARGS,TOP,SEED) runs a testbench over a gate netlist from unknown values, with
# the cells' timing paths and checks off.
sim_gates = (mkdir -p $(1) && cd $(1) && \
  timeout $(SIM_TIMEOUT) $(POPPY) sim -nospecify $(2) --top $(3) --seed $(4) 2>&1 | tee sim_$(4).log)
