# FRONT END BRING-UP
# One harness per shipped build, with the bound checkers. The build's parameters are repeated as
# plusargs so that the test can check BUILD and size the model.
IFM_SMOKE_BUILDS := default min
TESTS += ifm-regs-smoke ifm-regs-smoke-min
TEST_OWN_BUILD += ifm-regs-smoke ifm-regs-smoke-min

IFM_SMOKE_ARGS_default := +num_notch=4 +lookahead=128
IFM_SMOKE_ARGS_min     := +num_notch=1 +lookahead=16
IFM_SMOKE_SEED         ?= 1

IFM_SMOKE_SRC   := $(ROOT)/dv/ifm/smoke/lao_ifm_smoke.cpp $(ROOT)/dv/ifm/model/lao_ifm_model.cpp
IFM_SMOKE_FLAGS := -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
                   -CFLAGS "-std=c++17 -O1 -I$(ROOT)/sw -I$(ROOT)/dv/ifm/model"
IFM_SMOKE_DEPS  := $(wildcard $(RTL_DIR)/ifm/*.sv $(RTL_DIR)/ifm/*.f $(RTL_DIR)/ifm/builds/*.f \
                     $(ROOT)/dv/ifm/bind/*.sv $(ROOT)/dv/ifm/model/* $(ROOT)/dv/ifm/smoke/*.cpp) \
                   $(RTL_DIR)/common/lao_reset.sv $(RTL_DIR)/common/lao_axil_if.sv \
                   $(ROOT)/sw/lao_ifm_regs.h

define ifm_smoke
$(BUILD)/ifm-smoke-$(1)/Vlao_ifm_top: $(IFM_SMOKE_DEPS)
	rm -rf $(BUILD)/ifm-smoke-$(1)
	$$(call sim_cpp_build,$(BUILD)/ifm-smoke-$(1),lao_ifm_top,$(IFM_SMOKE_FLAGS) \
	  -F $(RTL_DIR)/ifm/builds/ifm_$(1).f $(IFM_DV_BIND) $(IFM_SMOKE_SRC))

.PHONY: test-$(2)
test-$(2): $(BUILD)/ifm-smoke-$(1)/Vlao_ifm_top
	rm -rf $(BUILD)/$(2) && mkdir -p $(BUILD)/$(2)
	cd $(BUILD)/$(2) && timeout $(SIM_TIMEOUT) $(BUILD)/ifm-smoke-$(1)/Vlao_ifm_top \
	  +seed=$(IFM_SMOKE_SEED) +verilator+seed+$(IFM_SMOKE_SEED) +verilator+rand+reset+2 \
	  $(IFM_SMOKE_ARGS_$(1)) 2>&1 | tee run.log
	grep -q '^PASS ifm-regs-smoke ' $(BUILD)/$(2)/run.log
endef

$(eval $(call ifm_smoke,default,ifm-regs-smoke))
$(eval $(call ifm_smoke,min,ifm-regs-smoke-min))
