TESTS += intake

INTAKE_SOURCES := -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/intake/intake.f $(DV_BIND) \
                  $(SIM_MACROS) $(ROOT)/dv/unit/intake/tb_intake.sv

# two seeds in the simulator from a random start state, one under Verilator for coverage
.PHONY: test-intake
test-intake:
	rm -rf $(BUILD)/intake
	$(call sim_sv_rand,$(BUILD)/intake,$(INTAKE_SOURCES),tb_intake,1,lao_intake)
	$(call sim_sv_rand,$(BUILD)/intake,$(INTAKE_SOURCES),tb_intake,2,lao_intake)
	$(call vl_cpp_build,$(BUILD)/intake/vl,tb_intake,--main --timing --x-assign unique --x-initial unique $(INTAKE_SOURCES))
	cd $(BUILD)/intake/vl && timeout $(SIM_TIMEOUT) ./Vtb_intake +seed=3 +verilator+seed+3 +verilator+rand+reset+2 \
	  2>&1 | tee run.log
	grep -q '^PASS' $(BUILD)/intake/sim_1.log
	grep -q '^PASS' $(BUILD)/intake/sim_2.log
	grep -q '^PASS' $(BUILD)/intake/vl/run.log
