TESTS += corr corr-min

CORR_SOURCES := -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/corr/corr.f \
                $(SIM_MACROS) $(ROOT)/dv/bind/lao_corr_chk.sv $(ROOT)/dv/bind/lao_corr_bind.sv $(DV_RAM_BIND) \
                $(ROOT)/dv/unit/corr/tb_corr.sv

CORR_MIN_DEFINES := +define+CORR_ENGINES=1 +define+CORR_DATA_TAPS=0 +define+CORR_VEVL_TAPS=0

# corr_run(NAME,DEFINES): two seeds in the simulator from a random start state, one under
# Verilator for coverage
define corr_run
	rm -rf $(BUILD)/$(1)
	$(call sim_sv_rand,$(BUILD)/$(1),$(2) $(CORR_SOURCES),tb,1,lao_corr)
	$(call sim_sv_rand,$(BUILD)/$(1),$(2) $(CORR_SOURCES),tb,2,lao_corr)
	$(call vl_cpp_build,$(BUILD)/$(1)/vl,tb,--main --timing $(2) $(CORR_SOURCES))
	cd $(BUILD)/$(1)/vl && timeout $(SIM_TIMEOUT) ./Vtb +seed=3 +verilator+seed+3 +verilator+rand+reset+2 \
	  2>&1 | tee run.log
	grep -q '^PASS' $(BUILD)/$(1)/sim_1.log
	grep -q '^PASS' $(BUILD)/$(1)/sim_2.log
	grep -q '^PASS' $(BUILD)/$(1)/vl/run.log
endef

.PHONY: test-corr test-corr-min
test-corr:
	$(call corr_run,corr,)

test-corr-min:
	$(call corr_run,corr-min,$(CORR_MIN_DEFINES))
