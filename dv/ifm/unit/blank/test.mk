TESTS += ifm-blank ifm-blank-x

# Both tests build what they need in folders of their own.
TEST_OWN_BUILD += ifm-blank ifm-blank-x

IFM_BLANK_DIR     := $(ROOT)/dv/ifm/unit/blank
IFM_BLANK_BUILD   := $(BUILD)/ifm-blank
IFM_BLANK_SAMPLES ?= 120000
IFM_BLANK_LONG    ?= 200000
IFM_BLANK_SOURCES := $(RTL_DIR)/common/lao_reset.sv $(RTL_DIR)/ifm/lao_ifm_pkg.sv \
                     $(RTL_DIR)/ifm/lao_ifm_stream_if.sv $(wildcard $(RTL_DIR)/ifm/lao_ifm_blank*.sv) \
                     $(ROOT)/dv/ifm/bind/lao_ifm_blank_chk.sv \
                     $(IFM_BLANK_DIR)/tb_ifm_blank.sv $(IFM_BLANK_DIR)/tb_ifm_blank.cpp \
                     $(ROOT)/dv/ifm/model/lao_ifm_model.cpp

# ifm_blank_flags(LOOKAHEAD): the harness is compiled for the build's look-ahead
ifm_blank_flags = -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  -GLOOKAHEAD=$(1) -CFLAGS "-std=c++17 -O1 -I$(ROOT)/dv/ifm/model -DTB_LOOKAHEAD=$(1)" \
  $(IFM_BLANK_SOURCES)

# ifm_blank_run(DIR,SEED,SAMPLES[,ARGS]): from a random start state
define ifm_blank_run
	cd $(1) && timeout $(SIM_TIMEOUT) ./Vtb_ifm_blank +seed=$(2) +verilator+seed+$(2) \
	  +verilator+rand+reset+2 +samples=$(3) $(4) 2>&1 | tee run_$(2).log
	grep -q '^PASS ifm-blank' $(1)/run_$(2).log
endef

# Both look-ahead builds run in the simulator, and the short one also under Verilator, which
# counts line and branch coverage. The first run goes past 2^17 samples before its first reset in
# the stream.
.PHONY: test-ifm-blank
test-ifm-blank:
	rm -rf $(IFM_BLANK_BUILD)
	$(call sim_cpp_build,$(IFM_BLANK_BUILD)/la128,tb_ifm_blank,$(call ifm_blank_flags,128))
	$(call ifm_blank_run,$(IFM_BLANK_BUILD)/la128,1,$(IFM_BLANK_LONG),+long=1)
	$(call sim_cpp_build,$(IFM_BLANK_BUILD)/la16,tb_ifm_blank,$(call ifm_blank_flags,16))
	$(call ifm_blank_run,$(IFM_BLANK_BUILD)/la16,2,$(IFM_BLANK_SAMPLES))
	$(call vl_cpp_build,$(IFM_BLANK_BUILD)/la16-vl,tb_ifm_blank,$(call ifm_blank_flags,16))
	$(call ifm_blank_run,$(IFM_BLANK_BUILD)/la16-vl,3,$(IFM_BLANK_SAMPLES))

# From unknown state in four-state simulation, both look-ahead builds
IFM_BLANK_X_SOURCES := $(RTL_DIR)/common/lao_reset.sv $(RTL_DIR)/ifm/lao_ifm_pkg.sv \
                       $(RTL_DIR)/ifm/lao_ifm_stream_if.sv $(wildcard $(RTL_DIR)/ifm/lao_ifm_blank*.sv) \
                       $(ROOT)/dv/ifm/bind/lao_ifm_blank_chk.sv $(IFM_BLANK_DIR)/tb_ifm_blank_x.sv

.PHONY: test-ifm-blank-x
test-ifm-blank-x:
	rm -rf $(BUILD)/ifm-blank-x
	$(call sim_sv,$(BUILD)/ifm-blank-x/la128,+define+TB_LOOKAHEAD=128 $(IFM_BLANK_X_SOURCES),tb_ifm_blank_x,1)
	grep -q '^PASS ifm-blank-x' $(BUILD)/ifm-blank-x/la128/sim_1.log
	$(call sim_sv,$(BUILD)/ifm-blank-x/la16,+define+TB_LOOKAHEAD=16 $(IFM_BLANK_X_SOURCES),tb_ifm_blank_x,2)
	grep -q '^PASS ifm-blank-x' $(BUILD)/ifm-blank-x/la16/sim_2.log

# Longer runs on more seeds, outside make test. Every seed runs, and the target fails if any did.
IFM_BLANK_SOAK_SEEDS   ?= 11 12 13 14 15 16 17 18
IFM_BLANK_SOAK_SAMPLES ?= 1000000

# ifm_blank_soak(DIR,ARGS)
define ifm_blank_soak
	cd $(1) && failed=0 && for s in $(IFM_BLANK_SOAK_SEEDS); do \
	  timeout $(SIM_TIMEOUT) ./Vtb_ifm_blank +seed=$$s +verilator+seed+$$s +verilator+rand+reset+2 \
	    +samples=$(IFM_BLANK_SOAK_SAMPLES) $(2) > run_$$s.log 2>&1 || true; \
	  tail -n 1 run_$$s.log; grep -q '^PASS ifm-blank' run_$$s.log || failed=$$((failed + 1)); \
	done && [ $$failed -eq 0 ]
endef

.PHONY: soak-ifm-blank
soak-ifm-blank:
	rm -rf $(BUILD)/ifm-blank-soak
	$(call sim_cpp_build,$(BUILD)/ifm-blank-soak/la128,tb_ifm_blank,$(call ifm_blank_flags,128))
	$(call sim_cpp_build,$(BUILD)/ifm-blank-soak/la16,tb_ifm_blank,$(call ifm_blank_flags,16))
	$(call ifm_blank_soak,$(BUILD)/ifm-blank-soak/la128,+long=1)
	$(call ifm_blank_soak,$(BUILD)/ifm-blank-soak/la16,)
