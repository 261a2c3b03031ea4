TESTS += acq

ACQ_SOURCES := -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/acq/acq.f \
               $(SIM_MACROS) $(ROOT)/dv/bind/lao_acq_chk.sv $(ROOT)/dv/bind/lao_acq_bind.sv \
               $(ROOT)/dv/unit/acq/tb_acq.sv

# two seeds in the simulator from a random start state, one under Verilator for coverage
.PHONY: test-acq
test-acq:
	rm -rf $(BUILD)/acq
	$(call sim_sv_rand,$(BUILD)/acq,$(ACQ_SOURCES),tb_acq,1,lao_acq)
	$(call sim_sv_rand,$(BUILD)/acq,$(ACQ_SOURCES),tb_acq,2,lao_acq)
	$(call vl_cpp_build,$(BUILD)/acq/vl,tb_acq,--main --timing --x-assign unique --x-initial unique $(ACQ_SOURCES))
	cd $(BUILD)/acq/vl && timeout $(SIM_TIMEOUT) ./Vtb_acq +seed=3 +verilator+seed+3 +verilator+rand+reset+2 \
	  2>&1 | tee run.log
	grep -q '^PASS' $(BUILD)/acq/sim_1.log
	grep -q '^PASS' $(BUILD)/acq/sim_2.log
	grep -q '^PASS' $(BUILD)/acq/vl/run.log
