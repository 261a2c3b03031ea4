TESTS += acq acq-wrap acq-tracker acq-abort

ACQ_SOURCES := -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/acq/acq.f \
               $(SIM_MACROS) $(ROOT)/dv/bind/lao_acq_chk.sv $(ROOT)/dv/bind/lao_acq_bind.sv $(DV_RAM_BIND) \
               $(ROOT)/dv/unit/acq/tb_acq.sv

# The scenarios share one Verilator build, which each runs in its own folder.
ACQ_VL_DIR  := $(BUILD)/acq-vl
ACQ_VL_DEPS := $(wildcard $(RTL_DIR)/common/* $(RTL_DIR)/acq/* $(RTL_DIR)/macros/* $(ROOT)/dv/macros/*) \
               $(ROOT)/dv/bind/lao_acq_chk.sv $(ROOT)/dv/bind/lao_acq_bind.sv $(DV_RAM_BIND) $(ROOT)/dv/unit/acq/tb_acq.sv
$(foreach t,acq acq-wrap acq-tracker acq-abort,$(eval TEST_NEEDS_$(t) := $(ACQ_VL_DIR)/Vtb_acq))

$(ACQ_VL_DIR)/Vtb_acq: $(ACQ_VL_DEPS)
	rm -rf $(ACQ_VL_DIR)
	$(call vl_cpp_build,$(ACQ_VL_DIR),tb_acq,--main --timing --x-assign unique --x-initial unique $(ACQ_SOURCES))

# acq_test(NAME,SCENARIO) runs one scenario of tb_acq: two seeds in the simulator from a random
# start state, one under Verilator for coverage
define acq_test
	rm -rf $(BUILD)/$(1)
	$(call sim_sv_rand,$(BUILD)/$(1),$(ACQ_SOURCES) +scenario=$(2),tb_acq,1,lao_acq)
	$(call sim_sv_rand,$(BUILD)/$(1),$(ACQ_SOURCES) +scenario=$(2),tb_acq,2,lao_acq)
	mkdir -p $(BUILD)/$(1)/vl
	cd $(BUILD)/$(1)/vl && timeout $(SIM_TIMEOUT) $(ACQ_VL_DIR)/Vtb_acq +seed=3 +scenario=$(2) +verilator+seed+3 \
	  +verilator+rand+reset+2 2>&1 | tee run.log
	grep -q '^PASS' $(BUILD)/$(1)/sim_1.log
	grep -q '^PASS' $(BUILD)/$(1)/sim_2.log
	grep -q '^PASS' $(BUILD)/$(1)/vl/run.log
endef

# The search scenario covers range checks, searches and cancels. The wrap scenario makes a bin
# correction wrap backwards across the start of the code, and the tracker scenario drives the peak
# tracker on its own with fewer cells than a search gives it. The abort scenario cancels a running
# search at every cycle of its range checks and code reads, each time with a search queued behind.
.PHONY: test-acq test-acq-wrap test-acq-tracker test-acq-abort
test-acq: $(ACQ_VL_DIR)/Vtb_acq
	$(call acq_test,acq,search)

test-acq-wrap: $(ACQ_VL_DIR)/Vtb_acq
	$(call acq_test,acq-wrap,wrap)

test-acq-tracker: $(ACQ_VL_DIR)/Vtb_acq
	$(call acq_test,acq-tracker,tracker)

test-acq-abort: $(ACQ_VL_DIR)/Vtb_acq
	$(call acq_test,acq-abort,abort)
