TESTS += acq acq-wrap acq-tracker

ACQ_SOURCES := -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/acq/acq.f \
               $(SIM_MACROS) $(ROOT)/dv/bind/lao_acq_chk.sv $(ROOT)/dv/bind/lao_acq_bind.sv \
               $(ROOT)/dv/unit/acq/tb_acq.sv

# acq_test(NAME,SCENARIO) runs one scenario of tb_acq: two seeds in the simulator from a random
# start state, one under Verilator for coverage
define acq_test
	rm -rf $(BUILD)/$(1)
	$(call sim_sv_rand,$(BUILD)/$(1),$(ACQ_SOURCES) +scenario=$(2),tb_acq,1,lao_acq)
	$(call sim_sv_rand,$(BUILD)/$(1),$(ACQ_SOURCES) +scenario=$(2),tb_acq,2,lao_acq)
	$(call vl_cpp_build,$(BUILD)/$(1)/vl,tb_acq,--main --timing --x-assign unique --x-initial unique $(ACQ_SOURCES))
	cd $(BUILD)/$(1)/vl && timeout $(SIM_TIMEOUT) ./Vtb_acq +seed=3 +scenario=$(2) +verilator+seed+3 \
	  +verilator+rand+reset+2 2>&1 | tee run.log
	grep -q '^PASS' $(BUILD)/$(1)/sim_1.log
	grep -q '^PASS' $(BUILD)/$(1)/sim_2.log
	grep -q '^PASS' $(BUILD)/$(1)/vl/run.log
endef

# The search scenario covers range checks, searches and cancels. The wrap scenario makes a bin
# correction wrap backwards across the start of the code, and the tracker scenario drives the peak
# tracker on its own with fewer cells than a search gives it.
.PHONY: test-acq test-acq-wrap test-acq-tracker
test-acq:
	$(call acq_test,acq,search)

test-acq-wrap:
	$(call acq_test,acq-wrap,wrap)

test-acq-tracker:
	$(call acq_test,acq-tracker,tracker)
