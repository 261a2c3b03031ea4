TESTS += ram

RAM_SOURCES := -F $(RTL_DIR)/common/common.f $(SIM_MACROS) $(DV_RAM_BIND) $(ROOT)/dv/unit/ram/tb_ram_check.sv \
               $(ROOT)/dv/unit/ram/tb_ram.sv

# Two seeds in the simulator with the wrappers from a random start state, one under Verilator for
# coverage.
.PHONY: test-ram
test-ram:
	rm -rf $(BUILD)/ram
	$(call sim_sv_rand,$(BUILD)/ram,--two-state-module lao_ram_1r1w $(RAM_SOURCES),tb_ram,1,lao_ram_sp)
	$(call sim_sv_rand,$(BUILD)/ram,--two-state-module lao_ram_1r1w $(RAM_SOURCES),tb_ram,2,lao_ram_sp)
	$(call vl_cpp_build,$(BUILD)/ram/vl,tb_ram,--main --timing $(RAM_SOURCES))
	cd $(BUILD)/ram/vl && timeout $(SIM_TIMEOUT) ./Vtb_ram +seed=3 +verilator+seed+3 +verilator+rand+reset+2 \
	  2>&1 | tee run.log
	grep -q '^PASS' $(BUILD)/ram/sim_1.log
	grep -q '^PASS' $(BUILD)/ram/sim_2.log
	grep -q '^PASS' $(BUILD)/ram/vl/run.log
