# FRONT END COVERAGE
# Line and branch coverage of the front end's RTL from its top tests in both builds, and the port
# cover points of lao_ifm_cov. The block's figures are reported apart from the tracking block's.
IFM_COV_BUILD    := $(BUILD)/coverage-ifm
IFM_COV_SV       := $(ROOT)/dv/ifm/coverage/lao_ifm_cov.sv
IFM_COV_TESTS    := $(IFM_TOP_TESTS) $(IFM_MIN_TESTS)
ifm_cov_build    = $(if $(filter ifm-top-min-%,$(1)),ifm_min,ifm_default)
ifm_cov_bin      = $(BUILD)/ifm-cov-$(1)/Vlao_ifm_top
ifm_cov_run      = $(BUILD)/$(1)-cov

define ifm_cov_bin_rule
$(call ifm_cov_bin,$(1)): $(IFM_TB_DEPS) $(IFM_COV_SV)
	rm -rf $(BUILD)/ifm-cov-$(1)
	$$(call vl_cpp_build,$(BUILD)/ifm-cov-$(1),lao_ifm_top,--coverage-user $(IFM_TB_VFLAGS) \
	  $(IFM_TB_CFLAGS) -F $(RTL_DIR)/ifm/builds/$(1).f $(IFM_TB_BIND) $(IFM_COV_SV) $(IFM_TB_CPP))
endef
$(foreach b,ifm_default ifm_min,$(eval $(call ifm_cov_bin_rule,$(b))))

# A failing test still leaves its data, and the report names it.
define ifm_cov_test
.PHONY: cover-$(1)
cover-$(1): $(call ifm_cov_bin,$(call ifm_cov_build,$(1)))
	rm -rf $(call ifm_cov_run,$(1)) && mkdir -p $(call ifm_cov_run,$(1))
	cd $(call ifm_cov_run,$(1)) && timeout $(SIM_TIMEOUT) $(call ifm_cov_bin,$(call ifm_cov_build,$(1))) \
	  +test=$(subst -min,,$(1)) +seed=$(IFM_TOP_SEED) +verilator+seed+$(IFM_TOP_SEED) \
	  +verilator+rand+reset+2 $(IFM_TB_PLUSARGS_$(call ifm_cov_build,$(1))) \
	  +verilator+coverage+file+coverage.dat > run.log 2>&1 || true
endef
$(foreach t,$(IFM_COV_TESTS),$(eval $(call ifm_cov_test,$(t))))

.PHONY: coverage-ifm
coverage: coverage-ifm
coverage-ifm: $(addprefix cover-,$(IFM_COV_TESTS))
	mkdir -p $(IFM_COV_BUILD)
	status=0; \
	python3 $(ROOT)/dv/coverage/coverage_report.py --root $(ROOT) --out $(IFM_COV_BUILD) \
	  --target $(COV_TARGET) --exclusions $(ROOT)/dv/ifm/coverage/exclusions.txt --label ifm \
	  --known $(KNOWN_ISSUES) \
	  $(foreach t,$(IFM_COV_TESTS),--run $(t) $(call ifm_cov_run,$(t))/coverage.dat \
	    $(call ifm_cov_run,$(t))/run.log '^PASS $(subst -min,,$(t)) ') \
	  > $(IFM_COV_BUILD)/report.txt 2>&1 || status=1; \
	python3 $(ROOT)/dv/ifm/coverage/cover_points.py --source $(IFM_COV_SV) \
	  $(foreach t,$(IFM_COV_TESTS),$(call ifm_cov_run,$(t))/coverage.dat) \
	  > $(IFM_COV_BUILD)/cover_points.txt 2>&1 || status=1; \
	cat $(IFM_COV_BUILD)/report.txt $(IFM_COV_BUILD)/cover_points.txt; \
	exit $$status
