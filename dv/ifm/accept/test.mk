IFM_ACCEPT_CASES := none cw twocw dme cwdme
IFM_ACCEPT_TESTS := $(addprefix ifm-accept-,$(IFM_ACCEPT_CASES))
TESTS += $(IFM_ACCEPT_TESTS)

# HARNESS BUILD
# One build of the front end with the acceptance harness serves every case, at both lengths. The
# bound checkers are left out: with them a case ran 35 times slower (126 s against 3.7 s for the
# shortened CW case), and the top-level tests run them on the same design.
IFM_ACCEPT_DIR  := $(ROOT)/dv/ifm/accept
IFM_ACCEPT_TB   := $(BUILD)/ifm-accept/tb/Vlao_ifm_top
IFM_ACCEPT_CPP  := $(IFM_ACCEPT_DIR)/lao_ifm_accept_main.cpp $(IFM_ACCEPT_DIR)/lao_ifm_accept.cpp \
                   $(IFM_ACCEPT_DIR)/lao_ifm_cn0.cpp $(ROOT)/dv/ifm/gen/lao_ifm_gen.cpp \
                   $(ROOT)/dv/ifm/model/lao_ifm_float.cpp $(ROOT)/dv/ifm/model/lao_ifm_model.cpp \
                   $(ROOT)/dv/gen/lao_codes.cpp
IFM_ACCEPT_INC  := -I$(IFM_ACCEPT_DIR) -I$(ROOT)/dv/ifm/gen -I$(ROOT)/dv/ifm/model -I$(ROOT)/dv/gen
IFM_ACCEPT_VFLAGS := -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
IFM_ACCEPT_DEPS := $(wildcard $(RTL_DIR)/ifm/*.sv $(RTL_DIR)/ifm/*.f $(RTL_DIR)/ifm/builds/*.f \
                     $(RTL_DIR)/common/*.sv $(ROOT)/dv/ifm/bind/*.sv \
                     $(IFM_ACCEPT_DIR)/*.cpp $(IFM_ACCEPT_DIR)/*.h $(ROOT)/dv/ifm/gen/* \
                     $(ROOT)/dv/ifm/model/lao_ifm_float.* $(ROOT)/dv/ifm/model/lao_ifm_model.*)

$(IFM_ACCEPT_TB): $(IFM_ACCEPT_DEPS)
	rm -rf $(BUILD)/ifm-accept/tb
	$(call sim_cpp_build,$(BUILD)/ifm-accept/tb,lao_ifm_top,$(IFM_ACCEPT_VFLAGS) \
	  -CFLAGS "-std=c++17 -O2 $(IFM_ACCEPT_INC)" -F $(RTL_DIR)/ifm/builds/ifm_default.f $(IFM_ACCEPT_CPP))

TEST_PREREQS += $(IFM_ACCEPT_TB)

# SHORTENED CASES
# One seed, 4 ms measured after 2 ms. Each checks what one short run can show (engagement, engaged
# stages and interrupts, blanked fraction, the loss of the clean case) and the design's loss against
# the floating-point model's. The loss targets of the other cases are 8-seed averages.
IFM_ACCEPT_SEED ?= 1

define ifm_accept_test
.PHONY: test-ifm-accept-$(1)
test-ifm-accept-$(1): $(IFM_ACCEPT_TB)
	rm -rf $(BUILD)/ifm-accept-$(1) && mkdir -p $(BUILD)/ifm-accept-$(1)
	cd $(BUILD)/ifm-accept-$(1) && timeout $(SIM_TIMEOUT) $(IFM_ACCEPT_TB) +case=$(1) \
	  +seed=$(IFM_ACCEPT_SEED) +length=short +verilator+seed+$(IFM_ACCEPT_SEED) \
	  +verilator+rand+reset+2 2>&1 | tee run.log
	grep -q '^PASS ifm-accept-$(1) ' $(BUILD)/ifm-accept-$(1)/run.log
endef
$(foreach c,$(IFM_ACCEPT_CASES),$(eval $(call ifm_accept_test,$(c))))

# RELEASE LENGTH
# Every case on seeds 1 to 8, 100 ms after 5 ms of convergence, ACCEPT_JOBS processes side by side,
# then the 8-seed averages against the targets. Not part of TESTS.
IFM_FULL_SEEDS   ?= 1 2 3 4 5 6 7 8
IFM_FULL_DIR     := $(BUILD)/accept-ifm-full
IFM_FULL_TIMEOUT ?= 172800
ACCEPT_JOBS      ?= 3

.PHONY: accept-ifm-full
accept-ifm-full: $(IFM_ACCEPT_TB)
	rm -rf $(IFM_FULL_DIR) && mkdir -p $(IFM_FULL_DIR)
	for c in $(IFM_ACCEPT_CASES); do for s in $(IFM_FULL_SEEDS); do echo "$$c $$s"; done; done | \
	  xargs -P $(ACCEPT_JOBS) -L 1 sh -c 'dir=$(IFM_FULL_DIR)/$$0-seed-$$1; mkdir -p $$dir && cd $$dir && \
	    begin=$$(date +%s); \
	    timeout $(IFM_FULL_TIMEOUT) $(IFM_ACCEPT_TB) +case=$$0 +seed=$$1 +length=full \
	      +verilator+seed+$$1 +verilator+rand+reset+2 > run.log 2>&1; \
	    echo "elapsed $$(( $$(date +%s) - begin )) s" >> run.log; true'
	python3 $(IFM_ACCEPT_DIR)/accept_combine.py $(words $(IFM_FULL_SEEDS)) $(IFM_FULL_DIR)/*/run.log | \
	  tee $(IFM_FULL_DIR)/summary.txt
	grep -q '^PASSED$$' $(IFM_FULL_DIR)/summary.txt

# CHAIN WITH THE TRACKING BLOCK
# The front end with its reset settings in front of the one-engine tracking block, under the
# tracking block's own harness. The harness is built for a top named lao_top, so the chain top's
# model takes that name. The front end's file list is read without a build's parameters, which
# would go to the chain top, so it runs at its defaults. The tracking block's checkers are in, the
# front end's are left out as in the acceptance build.
IFM_CHAIN_TB    := $(BUILD)/ifm-chain/tb/Vlao_top
IFM_CHAIN_CPP   := $(wildcard $(ROOT)/dv/tb/*.cpp) $(IFM_ACCEPT_DIR)/lao_ifm_chain.cpp \
                   $(ROOT)/dv/ifm/gen/lao_ifm_gen.cpp $(ROOT)/dv/model/lao_model.cpp \
                   $(ROOT)/dv/model/lao_loop_model.cpp $(ROOT)/dv/model/lao_acq_model.cpp \
                   $(ROOT)/dv/gen/lao_codes.cpp $(ROOT)/dv/gen/lao_siggen.cpp
IFM_CHAIN_CFLAGS := -CFLAGS "-std=c++17 -O1 -I$(ROOT)/sw -I$(ROOT)/dv/tb -I$(ROOT)/dv/tests \
                    -I$(ROOT)/dv/model -I$(ROOT)/dv/gen -I$(ROOT)/dv/ifm/gen"
IFM_CHAIN_DEPS  := $(IFM_ACCEPT_DEPS) $(wildcard $(RTL_DIR)/*.f $(RTL_DIR)/*/*.f $(RTL_DIR)/*/*.sv \
                     $(ROOT)/dv/bind/*.sv $(ROOT)/dv/macros/* $(ROOT)/dv/tb/* $(ROOT)/dv/tests/*.h \
                     $(ROOT)/dv/model/* $(ROOT)/dv/gen/* $(ROOT)/sw/lao_regs.h)

$(IFM_CHAIN_TB): $(IFM_CHAIN_DEPS)
	rm -rf $(BUILD)/ifm-chain/tb
	$(call sim_cpp_build,$(BUILD)/ifm-chain/tb,lao_ifm_chain_tb,--prefix Vlao_top $(IFM_ACCEPT_VFLAGS) \
	  -Wno-MODDUP $(IFM_CHAIN_CFLAGS) $(SIM_MACROS) -F $(RTL_DIR)/builds/one_engine.f -F $(RTL_DIR)/ifm/ifm.f \
	  $(DV_BIND) $(ROOT)/dv/bind/lao_acq_hook.sv $(IFM_ACCEPT_DIR)/lao_ifm_chain_tb.sv $(IFM_CHAIN_CPP))

TESTS        += ifm-chain
TEST_PREREQS += $(IFM_CHAIN_TB)

.PHONY: test-ifm-chain
test-ifm-chain: $(IFM_CHAIN_TB)
	rm -rf $(BUILD)/ifm-chain/run && mkdir -p $(BUILD)/ifm-chain/run
	cd $(BUILD)/ifm-chain/run && timeout $(SIM_TIMEOUT) $(IFM_CHAIN_TB) +test=ifm-chain +seed=1 \
	  +engines=1 +verilator+seed+1 +verilator+rand+reset+2 2>&1 | tee run.log
	grep -q '^PASS ifm-chain ' $(BUILD)/ifm-chain/run/run.log
