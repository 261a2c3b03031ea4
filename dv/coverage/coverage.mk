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

# The unit tests write their coverage data into their own folders of build/. When make test runs in
# the same make, coverage waits for its runs instead of starting them a second time, and a refresh
# takes the test's lock, so that a make test started separately is never cleared under its feet.
COV_WITH_TEST := $(filter test,$(MAKECMDGOALS))

COV_UNIT_STEPS := $(addprefix cov-unit-,$(COV_UNIT_TESTS))
COV_TOP_STEPS   = $(addprefix cov-top-,$(COV_TOP_TESTS))
COV_TOP_RULES  := $(sort $(TOP_TESTS) $(REVIEW_TESTS) $(REVIEW_COV_TESTS))

.PHONY: coverage coverage-default coverage-builds $(COV_UNIT_STEPS) $(addprefix cov-top-,$(COV_TOP_RULES))

# The default build's report checks the command cross and the test plan's cover points as well,
# and each other shipped build is measured on its own (below). Every step is a job of this make.
coverage: coverage-builds coverage-default

$(COV_UNIT_STEPS): cov-unit-%: $(if $(COV_WITH_TEST),run-test-%)
	@mkdir -p $(TEST_LOCKS) && exec 9> $(TEST_LOCKS)/$*.lock && flock 9 && \
	$(call cov_refresh,$(call cov_unit_data,$*),test-$*,$(RTL_DIR)/common $(RTL_DIR)/$(call cov_unit_dir,$*))
$(foreach t,$(COV_UNIT_TESTS),$(if $(TEST_NEEDS_$(t)),$(eval cov-unit-$(t): | $(TEST_NEEDS_$(t)))))

$(addprefix cov-top-,$(COV_TOP_RULES)): cov-top-%: $(TOP_COV_DIR)/Vlao_top
	@$(call cov_refresh,$(call cov_top_data,$*),cover-$*,$(RTL_DIR))

coverage-default: $(TOP_COV_DIR)/Vlao_top $(COV_UNIT_STEPS) $(COV_TOP_STEPS)
	@[ -n "$(strip $(COV_TOP_TESTS))" ] || { echo "coverage: no top tests registered"; exit 1; }
	mkdir -p $(COV_BUILD)
	python3 $(COV_DIR)/coverage_report.py --root $(ROOT) --out $(COV_BUILD) --target $(COV_TARGET) \
	  --exclusions $(COV_EXCLUSIONS) --plan $(COV_PLAN) --known $(KNOWN_ISSUES) \
	  $(foreach t,$(COV_UNIT_TESTS),--run $(t) $(call cov_unit_data,$(t)) $(call cov_unit_log,$(t)) '$(call cov_unit_pass,$(t))') \
	  $(foreach t,$(COV_TOP_TESTS),--run $(t) $(call cov_top_data,$(t)) $(call cov_top_log,$(t)) '^PASS $(t) ') \
	  2>&1 | tee $(COV_BUILD)/report.txt

# PER-BUILD COVERAGE
# Every other shipped build runs a subset of the top tests in a cover build of its own, all builds
# side by side. A build's figures count only the RTL points present in its own data, so code that
# the build leaves out is not held against it. A point counts as covered when the build's runs or a
# unit test executed it, as in the default report. The cross and the cover points are checked on the
# default build only, because several of them need the acquisition engine or 24 channels.
# The top tests other than top-reset address channels beyond the three of the one-engine build, so
# that build runs top-reset alone.
COV_BUILDS      := no_acq no_data no_vevl one_engine
COV_BUILD_TESTS ?= top-reset top-commands top-dumps top-track
cov_build_tests = $(if $(filter one_engine,$(1)),top-reset,$(COV_BUILD_TESTS))

cov_build_bin  = $(BUILD)/top-cov-$(1)/Vlao_top
cov_build_run  = $(BUILD)/cov-$(1)/$(2)
cov_build_data = $(call cov_build_run,$(1),$(2))/coverage.dat
cov_build_log  = $(call cov_build_run,$(1),$(2))/run.log

COV_BUILD_RUNS := $(foreach b,$(COV_BUILDS),$(foreach t,$(call cov_build_tests,$(b)),cov-run-$(b)-$(t)))

.PHONY: coverage-build-bins $(addprefix cov-bin-,$(COV_BUILDS)) $(addprefix coverage-,$(COV_BUILDS)) \
        $(COV_BUILD_RUNS)

coverage-builds: $(addprefix coverage-,$(COV_BUILDS))

coverage-build-bins: $(addprefix cov-bin-,$(COV_BUILDS))

$(addprefix cov-bin-,$(COV_BUILDS)): cov-bin-%:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) TOP_TB_BUILD=$* $(call cov_build_bin,$*)

# cov_build_step(BUILD,TEST) runs one test on a build's cover binary, unless its data is newer than
# the binary. A failing test is reported by the coverage report.
define cov_build_step
cov-run-$(1)-$(2): cov-bin-$(1)
	@dir=$(call cov_build_run,$(1),$(2)); \
	if [ -f $$$$dir/coverage.dat ] && [ $$$$dir/coverage.dat -nt $(call cov_build_bin,$(1)) ]; then \
	  exit 0; \
	fi; \
	rm -rf $$$$dir && mkdir -p $$$$dir && cd $$$$dir && \
	{ timeout $(SIM_TIMEOUT) $(call cov_build_bin,$(1)) +test=$(2) +seed=$(TOP_SEED) \
	  +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 $(TOP_TB_PLUSARGS_$(1)) \
	  +verilator+coverage+file+coverage.dat > run.log 2>&1 || echo "coverage: $(1):$(2) failed"; }
endef
$(foreach b,$(COV_BUILDS),$(foreach t,$(call cov_build_tests,$(b)),$(eval $(call cov_build_step,$(b),$(t)))))

$(addprefix coverage-,$(COV_BUILDS)): coverage-%:
	mkdir -p $(COV_BUILD)-$*
	python3 $(COV_DIR)/coverage_report.py --root $(ROOT) --out $(COV_BUILD)-$* --target $(COV_TARGET) \
	  --exclusions $(COV_EXCLUSIONS) --known $(KNOWN_ISSUES) --label $* \
	  $(foreach t,$(call cov_build_tests,$*),--scope $(call cov_build_data,$*,$(t))) \
	  $(foreach t,$(COV_UNIT_TESTS),--run $(t) $(call cov_unit_data,$(t)) $(call cov_unit_log,$(t)) '$(call cov_unit_pass,$(t))') \
	  $(foreach t,$(call cov_build_tests,$*),--run $*:$(t) $(call cov_build_data,$*,$(t)) $(call cov_build_log,$*,$(t)) '^PASS $(t) ') \
	  2>&1 | tee $(COV_BUILD)-$*/report.txt

$(foreach b,$(COV_BUILDS),$(eval coverage-$(b): $(addprefix cov-run-$(b)-,$(call cov_build_tests,$(b))) \
  $(COV_UNIT_STEPS)))
