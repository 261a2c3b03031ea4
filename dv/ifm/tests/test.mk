TESTS += ifm-model

IFM_MODEL_DIR      := $(ROOT)/dv/ifm/model
IFM_MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(IFM_MODEL_DIR)

# host compiler only, no simulator involved
.PHONY: test-ifm-model
test-ifm-model:
	rm -rf $(BUILD)/ifm-model && mkdir -p $(BUILD)/ifm-model
	$(CXX) $(IFM_MODEL_CXXFLAGS) $(IFM_MODEL_DIR)/lao_ifm_model.cpp \
	  $(ROOT)/dv/ifm/tests/model/lao_ifm_model_check.cpp -o $(BUILD)/ifm-model/check
	cd $(BUILD)/ifm-model && timeout $(SIM_TIMEOUT) ./check 2>&1 | tee check.log
	grep -q '^PASSED$$' $(BUILD)/ifm-model/check.log

# TOP-LEVEL HARNESS
# One harness binary per build holds every top test; each test runs it in build/<test>/ from a
# random initial state. The build parameters are repeated as plusargs for the scoreboard.
IFM_TOP_TESTS := ifm-top-stream ifm-top-rates ifm-top-traffic ifm-top-apply ifm-top-commands \
                 ifm-top-duty ifm-top-saturation ifm-top-reset ifm-top-strobe ifm-top-overrun \
                 ifm-top-access ifm-top-regs-reserved
IFM_MIN_TESTS := $(subst ifm-top-,ifm-top-min-,$(IFM_TOP_TESTS))
TESTS += $(IFM_TOP_TESTS) $(IFM_MIN_TESTS)

IFM_TB_PLUSARGS_ifm_default := +num_notch=4 +lookahead=128
IFM_TB_PLUSARGS_ifm_min     := +num_notch=1 +lookahead=16

IFM_TB_CPP    := $(wildcard $(ROOT)/dv/ifm/tb/*.cpp) $(wildcard $(ROOT)/dv/ifm/tests/*.cpp) \
                 $(ROOT)/dv/ifm/model/lao_ifm_model.cpp
IFM_TB_CFLAGS := -CFLAGS "-std=c++17 -I$(ROOT)/dv/ifm/tb -I$(ROOT)/dv/ifm/model -I$(ROOT)/dv/common"
IFM_TB_VFLAGS := -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
IFM_TB_BIND   := $(wildcard $(ROOT)/dv/ifm/bind/*.sv)
IFM_TB_DEPS   := $(wildcard $(RTL_DIR)/ifm/*.sv $(RTL_DIR)/ifm/*.f $(RTL_DIR)/ifm/builds/*.f \
                   $(RTL_DIR)/common/*.sv $(ROOT)/dv/ifm/bind/*.sv $(ROOT)/dv/ifm/tb/* \
                   $(ROOT)/dv/ifm/tests/*.cpp $(ROOT)/dv/ifm/model/lao_ifm_model.* $(ROOT)/dv/common/*)

ifm_tb_dir = $(BUILD)/ifm-tb-$(1)

# ifm_tb_rule(BUILD_NAME)
define ifm_tb_rule
$(call ifm_tb_dir,$(1))/Vlao_ifm_top: $(IFM_TB_DEPS)
	rm -rf $(call ifm_tb_dir,$(1))
	$$(call sim_cpp_build,$(call ifm_tb_dir,$(1)),lao_ifm_top,-CFLAGS -O1 $(IFM_TB_VFLAGS) \
	  $(IFM_TB_CFLAGS) -F $(RTL_DIR)/ifm/builds/$(1).f $(IFM_TB_BIND) $(IFM_TB_CPP))
endef
$(foreach b,ifm_default ifm_min,$(eval $(call ifm_tb_rule,$(b))))

IFM_TOP_SEED ?= 1

# ifm_top_run(BUILD_NAME,TEST,HARNESS_TEST)
define ifm_top_run
	rm -rf $(BUILD)/$(2) && mkdir -p $(BUILD)/$(2)
	cd $(BUILD)/$(2) && timeout $(SIM_TIMEOUT) $(call ifm_tb_dir,$(1))/Vlao_ifm_top +test=$(3) \
	  +seed=$(IFM_TOP_SEED) +verilator+seed+$(IFM_TOP_SEED) +verilator+rand+reset+2 \
	  $(IFM_TB_PLUSARGS_$(1)) 2>&1 | tee run.log
	grep -q '^PASS $(3) ' $(BUILD)/$(2)/run.log
endef

define ifm_top_test
.PHONY: test-$(2)
test-$(2): $(call ifm_tb_dir,$(1))/Vlao_ifm_top
	$$(call ifm_top_run,$(1),$(2),$(3))
TEST_NEEDS_$(2) := $(call ifm_tb_dir,$(1))/Vlao_ifm_top
endef

$(foreach t,$(IFM_TOP_TESTS),$(eval $(call ifm_top_test,ifm_default,$(t),$(t))))
$(foreach t,$(IFM_MIN_TESTS),$(eval $(call ifm_top_test,ifm_min,$(t),$(subst -min,,$(t)))))
include $(ROOT)/dv/ifm/coverage/coverage.mk

# SEED SWEEP
# Every top test on IFM_SEEDS in both builds, outside make test. The summary is
# build/ifm-top-seeds/summary.txt, and the target fails if any run failed.
IFM_SEEDS ?= 1 2 3 4 5 6 7 8

.PHONY: ifm-top-seeds
ifm-top-seeds: $(call ifm_tb_dir,ifm_default)/Vlao_ifm_top $(call ifm_tb_dir,ifm_min)/Vlao_ifm_top
	rm -rf $(BUILD)/ifm-top-seeds && mkdir -p $(BUILD)/ifm-top-seeds
	for t in $(IFM_TOP_TESTS) $(IFM_MIN_TESTS); do \
	  case $$t in ifm-top-min-*) b=ifm_min; args="$(IFM_TB_PLUSARGS_ifm_min)";; \
	    *) b=ifm_default; args="$(IFM_TB_PLUSARGS_ifm_default)";; esac; \
	  name=$${t/-min/}; \
	  for s in $(IFM_SEEDS); do \
	    log=$(BUILD)/ifm-top-seeds/$$t-$$s.log; \
	    (cd $(BUILD)/ifm-top-seeds && timeout $(SIM_TIMEOUT) $(BUILD)/ifm-tb-$$b/Vlao_ifm_top +test=$$name \
	      +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 $$args > $$log 2>&1) || true; \
	    if grep -q "^PASS $$name " $$log; then echo "PASS $$t seed $$s"; else echo "FAIL $$t seed $$s"; fi; \
	  done; \
	done | tee $(BUILD)/ifm-top-seeds/summary.txt
	! grep -q '^FAIL' $(BUILD)/ifm-top-seeds/summary.txt
