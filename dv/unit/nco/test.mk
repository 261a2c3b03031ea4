TESTS += nco nco-one

NCO_SOURCES := -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/nco/nco.f \
               $(SIM_MACROS) $(ROOT)/dv/bind/lao_nco_chk.sv $(ROOT)/dv/bind/lao_nco_bind.sv $(DV_RAM_BIND) \
               $(ROOT)/dv/unit/nco/tb_nco.sv

# two seeds in the simulator from a random start state, one under Verilator for coverage
.PHONY: test-nco
test-nco:
	rm -rf $(BUILD)/nco
	$(call sim_sv_rand,$(BUILD)/nco,$(NCO_SOURCES),tb_nco,1,lao_nco)
	$(call sim_sv_rand,$(BUILD)/nco,$(NCO_SOURCES),tb_nco,2,lao_nco)
	$(call vl_cpp_build,$(BUILD)/nco/vl,tb_nco,--main --timing --x-assign unique --x-initial unique $(NCO_SOURCES))
	cd $(BUILD)/nco/vl && timeout $(SIM_TIMEOUT) ./Vtb_nco +seed=3 +verilator+seed+3 +verilator+rand+reset+2 \
	  2>&1 | tee run.log
	grep -q '^PASS' $(BUILD)/nco/sim_1.log
	grep -q '^PASS' $(BUILD)/nco/sim_2.log
	grep -q '^PASS' $(BUILD)/nco/vl/run.log

# the one-engine build, whose three channels carry no L = 10230 code
.PHONY: test-nco-one
test-nco-one:
	rm -rf $(BUILD)/nco-one
	$(call sim_sv_rand,$(BUILD)/nco-one,+define+NCO_ENGINES=1 $(NCO_SOURCES),tb_nco,1,lao_nco)
	grep -q '^PASS' $(BUILD)/nco-one/sim_1.log
