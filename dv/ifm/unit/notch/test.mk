TESTS += ifm-notch

# The harness is built for stage 1, so that commands to other stages and the cascade flags of a
# stage before it are exercised, and once more for stage 0.
IFM_NOTCH_DIR     := $(BUILD)/ifm-notch
IFM_NOTCH_SOURCES := $(RTL_DIR)/ifm/lao_ifm_pkg.sv $(RTL_DIR)/ifm/lao_ifm_stream_if.sv \
                     $(RTL_DIR)/common/lao_reset.sv $(RTL_DIR)/ifm/lao_ifm_notch.sv \
                     $(ROOT)/dv/ifm/bind/lao_ifm_notch_chk.sv $(ROOT)/dv/ifm/unit/notch/tb_ifm_notch.sv
IFM_NOTCH_CPP     := $(ROOT)/dv/ifm/unit/notch/tb_ifm_notch.cpp $(ROOT)/dv/ifm/model/lao_ifm_model.cpp
IFM_NOTCH_ARGS    := -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
                     -CFLAGS "-std=c++17 -O1 -I$(ROOT)/dv/ifm/model" $(IFM_NOTCH_SOURCES) $(IFM_NOTCH_CPP)

# ifm_notch_run(BINARY,DIR,TEST,SEED)
define ifm_notch_run
	cd $(2) && timeout $(SIM_TIMEOUT) $(1) +test=$(3) +seed=$(4) +verilator+seed+$(4) \
	  +verilator+rand+reset+2 2>&1 | tee $(3)_$(4).log
	grep -q '^PASS ifm-notch $(3) seed $(4)$$' $(2)/$(3)_$(4).log
endef

.PHONY: test-ifm-notch cover-ifm-notch
test-ifm-notch:
	rm -rf $(IFM_NOTCH_DIR)
	$(call sim_cpp_build,$(IFM_NOTCH_DIR),tb_ifm_notch,-GSTAGE=1 $(IFM_NOTCH_ARGS))
	$(call ifm_notch_run,./Vtb_ifm_notch,$(IFM_NOTCH_DIR),random,1)
	$(call ifm_notch_run,./Vtb_ifm_notch,$(IFM_NOTCH_DIR),random,2)
	$(call ifm_notch_run,./Vtb_ifm_notch,$(IFM_NOTCH_DIR),random,3)
	$(call ifm_notch_run,./Vtb_ifm_notch,$(IFM_NOTCH_DIR),tone,1)
	$(call sim_cpp_build,$(IFM_NOTCH_DIR)/stage0,tb_ifm_notch,-GSTAGE=0 $(IFM_NOTCH_ARGS))
	$(call ifm_notch_run,./Vtb_ifm_notch,$(IFM_NOTCH_DIR)/stage0,random,4)

# line and branch coverage of the stage under Verilator
cover-ifm-notch:
	rm -rf $(IFM_NOTCH_DIR)-cov
	$(call vl_cpp_build,$(IFM_NOTCH_DIR)-cov,tb_ifm_notch,-GSTAGE=1 $(IFM_NOTCH_ARGS))
	$(call ifm_notch_run,./Vtb_ifm_notch +verilator+coverage+file+coverage_1.dat,$(IFM_NOTCH_DIR)-cov,random,1)
	$(call ifm_notch_run,./Vtb_ifm_notch +verilator+coverage+file+coverage_tone.dat,$(IFM_NOTCH_DIR)-cov,tone,1)
