TESTS += fifo_flops fifo_ram

FIFO_SOURCES := -F $(RTL_DIR)/common/common.f $(ROOT)/dv/bind/lao_fifo_chk.sv \
                $(SIM_MACROS) $(ROOT)/dv/bind/lao_bind_common.sv $(DV_RAM_BIND) $(ROOT)/dv/unit/fifo/tb_fifo.sv

# fifo_run(NAME,PARAMS)
define fifo_run
	rm -rf $(BUILD)/$(1)
	$(call sim_sv_rand,$(BUILD)/$(1),$(2) $(FIFO_SOURCES),tb_fifo,1,lao_fifo)
	$(call sim_sv,$(BUILD)/$(1),$(2) $(FIFO_SOURCES),tb_fifo,2)
	$(call vl_cpp_build,$(BUILD)/$(1)/vl,tb_fifo,--main --timing --x-assign unique --x-initial unique $(2) $(FIFO_SOURCES))
	cd $(BUILD)/$(1)/vl && timeout $(SIM_TIMEOUT) ./Vtb_fifo +seed=3 +verilator+seed+3 +verilator+rand+reset+2 \
	  2>&1 | tee run.log
	grep -q '^PASS' $(BUILD)/$(1)/sim_1.log
	grep -q '^PASS' $(BUILD)/$(1)/sim_2.log
	grep -q '^PASS' $(BUILD)/$(1)/vl/run.log
endef

.PHONY: test-fifo_flops test-fifo_ram
test-fifo_flops:
	$(call fifo_run,fifo_flops,-GDEPTH=5 -GWIDTH=12)

test-fifo_ram:
	$(call fifo_run,fifo_ram,-GDEPTH=512 -GWIDTH=16)
