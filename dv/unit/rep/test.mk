TESTS += rep

REP_SOURCES := -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/rep/rep.f \
               $(SIM_MACROS) $(ROOT)/dv/bind/lao_rep_chk.sv $(ROOT)/dv/bind/lao_rep_bind.sv $(DV_RAM_BIND) \
               $(ROOT)/dv/unit/rep/tb_rep.sv

# one engine without the optional taps, for the absent-tap outputs and the smallest build
REP_MIN_DEFINES := +define+TB_ENGINES=1 +define+TB_DATA_TAPS=0 +define+TB_VEVL_TAPS=0

# two seeds of the default build and one of the smallest in the simulator from a random start
# state, one seed under Verilator for coverage
.PHONY: test-rep
test-rep:
	rm -rf $(BUILD)/rep/sim $(BUILD)/rep/min $(BUILD)/rep/vl
	$(call sim_sv_rand,$(BUILD)/rep/sim,$(REP_SOURCES),tb,1,lao_rep)
	$(call sim_sv_rand,$(BUILD)/rep/sim,$(REP_SOURCES),tb,2,lao_rep)
	$(call sim_sv_rand,$(BUILD)/rep/min,$(REP_MIN_DEFINES) $(REP_SOURCES),tb,3,lao_rep)
	$(call vl_cpp_build,$(BUILD)/rep/vl,tb,--main --timing --x-assign unique --x-initial unique $(REP_SOURCES))
	cd $(BUILD)/rep/vl && timeout $(SIM_TIMEOUT) ./Vtb +seed=4 +verilator+seed+4 +verilator+rand+reset+2 \
	  2>&1 | tee run.log
	grep -q '^test-rep passed$$' $(BUILD)/rep/sim/sim_1.log
	grep -q '^test-rep passed$$' $(BUILD)/rep/sim/sim_2.log
	grep -q '^test-rep passed$$' $(BUILD)/rep/min/sim_3.log
	grep -q '^test-rep passed$$' $(BUILD)/rep/vl/run.log
