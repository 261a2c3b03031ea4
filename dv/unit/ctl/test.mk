TESTS += ctl ctl-no-acq ctl-time-capture ctl-event-drops ctl-cancel-commit ctl-handoff-late ctl-code-gate \
         ctl-cmd-strobes ctl-tload-acq ctl-tload-start ctl-sec-wipe ctl-eval-bound

CTL_SOURCES := -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/ctl/ctl.f \
               $(SIM_MACROS) $(ROOT)/dv/bind/lao_ctl_chk.sv $(ROOT)/dv/bind/lao_ctl_cov.sv \
               $(ROOT)/dv/bind/lao_ctl_bind.sv $(DV_RAM_BIND) $(ROOT)/dv/unit/ctl/tb_ctl.sv

# Two seeds in the simulator from a random start state, and one under Verilator for line, branch
# and covergroup coverage. The build without the acquisition engine runs in the simulator only,
# because a Verilator build of this unit takes about four minutes.
.PHONY: test-ctl test-ctl-no-acq
test-ctl:
	rm -rf $(BUILD)/ctl
	$(call sim_sv_rand,$(BUILD)/ctl,$(CTL_SOURCES),tb,1,lao_ctl)
	$(call sim_sv_rand,$(BUILD)/ctl,$(CTL_SOURCES),tb,2,lao_ctl)
	$(call vl_cpp_build,$(BUILD)/ctl/vl,tb,--main --timing --coverage-user $(CTL_SOURCES))
	cd $(BUILD)/ctl/vl && timeout $(SIM_TIMEOUT) ./Vtb +seed=3 +verilator+seed+3 +verilator+rand+reset+2 \
	  2>&1 | tee run.log
	grep -q '^PASS' $(BUILD)/ctl/sim_1.log
	grep -q '^PASS' $(BUILD)/ctl/sim_2.log
	grep -q '^PASS' $(BUILD)/ctl/vl/run.log

test-ctl-no-acq:
	rm -rf $(BUILD)/ctl-no-acq
	$(call sim_sv_rand,$(BUILD)/ctl-no-acq,+define+CTL_NO_ACQ $(CTL_SOURCES),tb,1,lao_ctl)
	$(call sim_sv_rand,$(BUILD)/ctl-no-acq,+define+CTL_NO_ACQ $(CTL_SOURCES),tb,2,lao_ctl)
	grep -q '^PASS' $(BUILD)/ctl-no-acq/sim_1.log
	grep -q '^PASS' $(BUILD)/ctl-no-acq/sim_2.log

# DIRECTED SCENARIOS
# Scenarios of the same testbench chosen by +scenario, two seeds each in the simulator.
CTL_SCENARIOS := time-capture:time_capture event-drops:event_drops cancel-commit:cancel_meets_commit \
                 handoff-late:handoff_late code-gate:code_gate cmd-strobes:cmd_strobes \
                 tload-acq:tload_acq tload-start:tload_start sec-wipe:sec_wipe \
                 eval-bound:eval_bound

# ctl_scenario(TEST,SCENARIO)
define ctl_scenario
.PHONY: test-ctl-$(1) test-ctl-$(1)-mut
test-ctl-$(1):
	rm -rf $$(BUILD)/ctl-$(1)
	$$(call sim_sv_rand,$$(BUILD)/ctl-$(1),$$(CTL_SOURCES) +scenario=$(2),tb,1,lao_ctl)
	$$(call sim_sv_rand,$$(BUILD)/ctl-$(1),$$(CTL_SOURCES) +scenario=$(2),tb,2,lao_ctl)
	grep -q '^PASS' $$(BUILD)/ctl-$(1)/sim_1.log
	grep -q '^PASS' $$(BUILD)/ctl-$(1)/sim_2.log

test-ctl-$(1)-mut:
	$$(call mutant_run,ctl-$(1)-mut,$$(CTL_SOURCES) +scenario=$(2),tb,lao_ctl,^PASS)
endef

$(foreach s,$(CTL_SCENARIOS),$(eval $(call ctl_scenario,$(word 1,$(subst :, ,$(s))),$(word 2,$(subst :, ,$(s))))))
