# COVERAGE
# Line and branch coverage of rtl/ from the Verilator builds of the unit and top tests, the command
# cross of lao_ctl_cov and the test plan's cover points. A test whose coverage data is missing or
# older than the RTL it covers is run first. The target fails while any figure misses its goal.
COV_DIR         := $(ROOT)/dv/coverage
COV_BUILD       := $(BUILD)/coverage
COV_TARGET      ?= 90
COV_UNIT_TESTS  := acq corr corr-min ctl fifo_flops fifo_ram intake nco ram rep trk trk-min
COV_TOP_TESTS    = $(TOP_TESTS) $(REVIEW_COV_TESTS)
COV_EXCLUSIONS  := $(COV_DIR)/exclusions.txt
COV_PLAN        := $(ROOT)/doc/test_plan.rst

cov_unit_data = $(BUILD)/$(1)/vl/coverage.dat
cov_unit_log  = $(BUILD)/$(1)/vl/run.log
cov_unit_pass = $(if $(filter rep,$(1)),^test-rep passed$$,^PASS)
cov_top_data  = $(BUILD)/$(1)-cov/coverage.dat
cov_top_log   = $(BUILD)/$(1)-cov/run.log

# unit directory of a unit test: fifo_flops -> common, ram -> common, corr-min -> corr
cov_unit_dir = $(if $(filter ram,$(1)),common,$(firstword $(subst -, ,$(subst fifo_,common ,$(1)))))

# cov_refresh(DATA,TARGET,DIRS) runs make TARGET when DATA is missing or older than an RTL source in
# DIRS. A failing test is reported by the coverage report, so the other tests still run.
cov_refresh = if [ ! -f $(1) ] || [ -n "$$(find $(3) -newer $(1) -name '*.sv' | head -1)" ]; then \
    $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(2) || echo "coverage: $(2) failed"; \
  fi

.PHONY: coverage
coverage:
	@[ -n "$(strip $(COV_TOP_TESTS))" ] || { echo "coverage: no top tests registered"; exit 1; }
	@$(foreach t,$(COV_UNIT_TESTS),$(call cov_refresh,$(call cov_unit_data,$(t)),test-$(t),$(RTL_DIR)/common \
	  $(RTL_DIR)/$(call cov_unit_dir,$(t)));)
	@$(foreach t,$(COV_TOP_TESTS),$(call cov_refresh,$(call cov_top_data,$(t)),cover-$(t),$(RTL_DIR));)
	mkdir -p $(COV_BUILD)
	python3 $(COV_DIR)/coverage_report.py --root $(ROOT) --out $(COV_BUILD) --target $(COV_TARGET) \
	  --exclusions $(COV_EXCLUSIONS) --plan $(COV_PLAN) --known $(KNOWN_ISSUES) \
	  $(foreach t,$(COV_UNIT_TESTS),--run $(t) $(call cov_unit_data,$(t)) $(call cov_unit_log,$(t)) '$(call cov_unit_pass,$(t))') \
	  $(foreach t,$(COV_TOP_TESTS),--run $(t) $(call cov_top_data,$(t)) $(call cov_top_log,$(t)) '^PASS $(t) ') \
	  2>&1 | tee $(COV_BUILD)/report.txt
