# Commands of the simulator, synthesis, router and equivalence checker, and the make functions
# through which the rest of the build reaches them.

POPPY   ?= poppy
GATESYN ?= gatesyn
LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

VERILATOR   ?= verilator
SIM_TIMEOUT ?= 1800

# compiler processes of one simulator build, which runs beside the other jobs of the make
BUILD_JOBS  ?= 2

# SIMULATION
# poppy exits non-zero on $error, $fatal or a failed assertion. Its output is kept as sim_SEED.log.
POPPY_SIM_FLAGS ?=

# sim_sv(BUILD_DIR,ARGS,TOP,SEED)
sim_sv = (mkdir -p $(1) && cd $(1) && \
  timeout $(SIM_TIMEOUT) $(POPPY) sim $(POPPY_SIM_FLAGS) $(2) --top $(3) --seed $(4) +seed=$(4) 2>&1 | tee sim_$(4).log)

# sim_sv_rand(BUILD_DIR,ARGS,TOP,SEED,DUT_MODULE)
sim_sv_rand = (mkdir -p $(1) && cd $(1) && \
  timeout $(SIM_TIMEOUT) $(POPPY) sim $(POPPY_SIM_FLAGS) $(2) --top $(3) --seed $(4) +seed=$(4) \
    --two-state=random:$(4) --two-state-module $(5) 2>&1 | tee sim_$(4).log)

# sim_cpp_build(BUILD_DIR,TOP_MODULE,ARGS), binary BUILD_DIR/V<TOP_MODULE>
sim_cpp_build = (mkdir -p $(1) && \
  $(POPPY) verilate --cc --exe --build -j $(BUILD_JOBS) --assert --top-module $(2) -Mdir $(1) $(3) \
    > $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; })

# vl_cpp_build(BUILD_DIR,TOP_MODULE,ARGS), binary BUILD_DIR/V<TOP_MODULE>, line and branch coverage
# The compiler's default -Os took over 20 minutes on the correlator's unit build, and -O1 about three.
# Options given by -MAKEFLAGS replace the -j of --build, so the job count is repeated there.
VL_OPT_FLAGS ?= -MAKEFLAGS "-j$(BUILD_JOBS) OPT_SLOW=-O0 OPT_FAST=-O1"
vl_cpp_build = (mkdir -p $(1) && \
  $(VERILATOR) --cc --exe --build -j $(BUILD_JOBS) --assert --coverage-line -Wno-fatal $(VL_OPT_FLAGS) \
    --top-module $(2) -Mdir $(1) $(3) > $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; })

# RELEASE-LENGTH HARNESS
# Built without --assert and with the simulator's fastest X handling. The open simulator's build
# compiles its model at -O2 instead of its default -Os. RELEASE_SIM picks the one the release runs use.
RELEASE_SIM ?= poppy
RELEASE_OPT_FLAGS ?= -MAKEFLAGS "-j$(BUILD_JOBS) OPT_SLOW=-O1 OPT_FAST=-O2 OPT_GLOBAL=-O2"

# release_cpp_build(BUILD_DIR,TOP_MODULE,ARGS), binary BUILD_DIR/V<TOP_MODULE>
release_cpp_build = (mkdir -p $(1) && \
  $(if $(filter poppy,$(RELEASE_SIM)),$(POPPY) verilate,$(VERILATOR) $(RELEASE_OPT_FLAGS)) \
    --cc --exe --build -j $(BUILD_JOBS) --x-assign fast --x-initial fast --top-module $(2) -Mdir $(1) $(3) \
    > $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; })

# SYNTHESIS LINT
# --rules chip with --no-latches refuses latches, combinational loops, undriven and multiply driven
# nets. The macro pin lists are read as trusted empty boxes.
MACRO_STUBS ?= $(wildcard $(RTL_DIR)/macros/*.sv)
ELAB_FLAGS  ?= --rules chip --no-latches $(addprefix --ours ,$(MACRO_STUBS)) \
  $(if $(MACRO_STUBS),--empty-blackboxes)

# The lint checks drivers before constants are propagated, so a register that is never loaded in one
# build (its only load gated by a tied-off input) passes it. The reference writer reports such a net as
# undriven after elaboration, and any undriven finding fails the step.
ELAB_REF_FLAGS ?= $(addprefix --blackbox ,$(basename $(notdir $(MACRO_STUBS)))) \
  $(if $(MACRO_STUBS),--empty-blackboxes)

# elab_lint(BUILD_DIR,FILELIST,PARAM_ARGS[,TOP]), TOP defaults to lao_top, FILELIST read with -F
elab_lint = (mkdir -p $(1) && cd $(1) && \
  $(GATESYN) lint --top $(if $(4),$(4),lao_top) $(ELAB_FLAGS) $(3) -F $(2) 2>&1 | tee elab.log && \
  $(GATESYN) ref --top $(if $(4),$(4),lao_top) $(ELAB_REF_FLAGS) $(3) -o elab_ref.v \
    --findings elab_ref.found -F $(2) $(MACRO_STUBS) > elab_ref.log 2>&1 && \
  [ -s elab_ref.found ] && \
  { ! grep -E '^undriven ' elab_ref.found > elab_undriven.txt || \
    { { echo "undriven nets after elaboration:"; cat elab_undriven.txt; } | tee -a elab.log; false; }; })

# PRESENCE CHECK
REQUIRED_TOOLS := $(VERILATOR) slang $(POPPY) $(GATESYN)

.PHONY: tools-check
tools-check:
	@absent=""; \
	for tool in $(REQUIRED_TOOLS); do command -v $$tool >/dev/null 2>&1 || absent="$$absent $$tool"; done; \
	if [ -n "$$absent" ]; then echo "not on PATH:$$absent" >&2; exit 1; fi
