TOP_TESTS := top-reset top-codes top-dumps top-commands top-track top-regs-reserved
TEST_PREREQS += $(TOP_TB_DIR)/Vlao_top
TESTS += $(TOP_TESTS)

# HARNESS BUILD
# One build of the harness holds every top test; each test runs it in build/<test>/. The build
# parameters given to the design are repeated as plusargs so that the tests can check BUILD.
TOP_TB_BUILD ?= default
TOP_TB_PLUSARGS_default    :=
TOP_TB_PLUSARGS_no_acq     := +acq=0
TOP_TB_PLUSARGS_no_data    := +data_taps=0
TOP_TB_PLUSARGS_no_vevl    := +vevl_taps=0
TOP_TB_PLUSARGS_one_engine := +engines=1

TOP_TB_RTL    ?= $(SIM_MACROS) -F $(RTL_DIR)/builds/$(TOP_TB_BUILD).f $(DV_BIND) \
                 $(ROOT)/dv/bind/lao_acq_hook.sv
TOP_TB_CPP    := $(wildcard $(ROOT)/dv/tb/*.cpp) $(wildcard $(ROOT)/dv/tests/*.cpp)
TOP_TB_MODEL  := $(ROOT)/dv/model/lao_model.cpp $(ROOT)/dv/model/lao_loop_model.cpp \
                 $(ROOT)/dv/model/lao_acq_model.cpp \
                 $(ROOT)/dv/gen/lao_codes.cpp $(ROOT)/dv/gen/lao_siggen.cpp
TOP_TB_CFLAGS := -CFLAGS "-std=c++17 -I$(ROOT)/sw -I$(ROOT)/dv/tb -I$(ROOT)/dv/tests \
                 -I$(ROOT)/dv/model -I$(ROOT)/dv/gen -I$(ROOT)/dv/common"
TOP_TB_VFLAGS := -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
TOP_TB_ARGS    = $(TOP_TB_VFLAGS) $(TOP_TB_CFLAGS) $(TOP_TB_RTL) $(TOP_TB_CPP) $(TOP_TB_MODEL)
TOP_TB_DEPS   := $(wildcard $(RTL_DIR)/*.f $(RTL_DIR)/*/*.f $(RTL_DIR)/*/*.sv $(ROOT)/dv/bind/*.sv \
                   $(ROOT)/dv/macros/* \
                   $(ROOT)/dv/tb/* $(ROOT)/dv/tests/* $(ROOT)/dv/model/* $(ROOT)/dv/gen/* \
                   $(ROOT)/dv/common/* $(ROOT)/sw/lao_regs.h)

TOP_TB_DIR  := $(BUILD)/top-tb-$(TOP_TB_BUILD)
TOP_COV_DIR := $(BUILD)/top-cov-$(TOP_TB_BUILD)
TOP_SEED    ?= 1

$(TOP_TB_DIR)/Vlao_top: $(TOP_TB_DEPS)
	rm -rf $(TOP_TB_DIR)
	$(call sim_cpp_build,$(TOP_TB_DIR),lao_top,-CFLAGS -O1 $(TOP_TB_ARGS))

# The design's initialisation code is compiled without optimisation because with it one file of the
# coverage build alone compiled for more than ten minutes.
$(TOP_COV_DIR)/Vlao_top: $(TOP_TB_DEPS)
	rm -rf $(TOP_COV_DIR)
	$(call vl_cpp_build,$(TOP_COV_DIR),lao_top,--coverage-user -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1" \
	  $(TOP_TB_ARGS))

# top_run(BINARY,DIR,TEST,EXTRA)
define top_run
	rm -rf $(2) && mkdir -p $(2)
	cd $(2) && timeout $(SIM_TIMEOUT) $(1) +test=$(3) +seed=$(TOP_SEED) +verilator+seed+$(TOP_SEED) \
	  +verilator+rand+reset+2 $(TOP_TB_PLUSARGS_$(TOP_TB_BUILD)) $(4) 2>&1 | tee run.log
	grep -q '^PASS $(3) ' $(2)/run.log
endef

define top_test
.PHONY: test-$(1) cover-$(1)
test-$(1): $(TOP_TB_DIR)/Vlao_top
	$$(call top_run,$(TOP_TB_DIR)/Vlao_top,$(BUILD)/$(1),$(1),)

cover-$(1): $(TOP_COV_DIR)/Vlao_top
	$$(call top_run,$(TOP_COV_DIR)/Vlao_top,$(BUILD)/$(1)-cov,$(1),+verilator+coverage+file+coverage.dat)
endef

$(foreach t,$(TOP_TESTS),$(eval $(call top_test,$(t))))

# line, branch and covergroup data of every top test, one coverage.dat per test
.PHONY: cover-top
cover-top: $(addprefix cover-,$(TOP_TESTS))

# START FROM RANDOM POWER-UP STATES
# The one-engine harness of dv/tests/review.mk run once per seed, each seed drawing its own initial
# state. The test fails if any seed fails, and lists those seeds.
RANDOM_START_SEEDS ?= 30
RANDOM_START_TB    := $(BUILD)/top-tb-review-one_engine/Vlao_top
TESTS              += top-one-random-start

.PHONY: test-top-one-random-start
test-top-one-random-start: $(RANDOM_START_TB)
	rm -rf $(BUILD)/top-one-random-start && mkdir -p $(BUILD)/top-one-random-start
	cd $(BUILD)/top-one-random-start && failed=""; \
	for seed in $$(seq 1 $(RANDOM_START_SEEDS)); do \
	  timeout $(SIM_TIMEOUT) $(RANDOM_START_TB) +test=top-one-random-start +seed=$$seed \
	    +verilator+seed+$$seed +verilator+rand+reset+2 +engines=1 > run_$$seed.log 2>&1 || true; \
	  grep -q "^PASS top-one-random-start " run_$$seed.log || failed="$$failed $$seed"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL top-one-random-start, seeds:$$failed" | tee run.log; exit 1; fi; \
	echo "PASS top-one-random-start $(RANDOM_START_SEEDS) seeds" | tee run.log
