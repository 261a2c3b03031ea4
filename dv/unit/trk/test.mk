TESTS += trk trk-min

TRK_SOURCES := -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/trk/trk.f \
               $(SIM_MACROS) $(ROOT)/dv/bind/lao_trk_chk.sv $(ROOT)/dv/bind/lao_trk_bind.sv $(DV_RAM_BIND) \
               $(ROOT)/dv/unit/trk/tb_trk.sv $(ROOT)/dv/unit/trk/tb_trk.cpp \
               $(ROOT)/dv/unit/trk/trk_model.cpp

TRK_MIN_DEFINES := +define+TRK_ENGINES=1 +define+TRK_NO_DATA_TAPS

# trk_run(NAME,DEFINES): two seeds in the simulator from a random start state, one under Verilator
# for coverage
define trk_run
	rm -rf $(BUILD)/$(1)
	$(call sim_sv_rand,$(BUILD)/$(1),$(2) $(TRK_SOURCES),tb_trk,1,lao_trk)
	$(call sim_sv_rand,$(BUILD)/$(1),$(2) $(TRK_SOURCES),tb_trk,2,lao_trk)
	$(call vl_cpp_build,$(BUILD)/$(1)/vl,tb_trk,--main --timing $(2) $(TRK_SOURCES))
	cd $(BUILD)/$(1)/vl && timeout $(SIM_TIMEOUT) ./Vtb_trk +seed=3 +verilator+seed+3 +verilator+rand+reset+2 \
	  2>&1 | tee run.log
	grep -q '^PASS' $(BUILD)/$(1)/sim_1.log
	grep -q '^PASS' $(BUILD)/$(1)/sim_2.log
	grep -q '^PASS' $(BUILD)/$(1)/vl/run.log
endef

.PHONY: test-trk test-trk-min
test-trk:
	$(call trk_run,trk,)

test-trk-min:
	$(call trk_run,trk-min,$(TRK_MIN_DEFINES))
