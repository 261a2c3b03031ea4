SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help

ROOT       := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR    ?= $(ROOT)/rtl
BUILD_ROOT ?= $(ROOT)/build
BUILD      := $(BUILD_ROOT)

# The checks run JOBS jobs side by side, by default one per core, when only check targets are named
# and no -j is given. Sub-makes share the job slots of the top-level make. Other targets, such as
# synthesis and layout, keep running one job at a time unless -j is given.
CHECK_GOALS := lint test elab formal coverage mutants
JOBS        ?= $(shell nproc 2>/dev/null || echo 2)
ifeq ($(MAKELEVEL),0)
ifneq ($(strip $(MAKECMDGOALS)),)
ifeq ($(filter-out $(CHECK_GOALS),$(MAKECMDGOALS))$(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif
endif
endif

include $(ROOT)/tools/tools.mk
include $(ROOT)/syn/syn.mk

# UNITS
# Units linted and elaborated on their own. The whole design is checked only once every unit of
# ALL_UNITS has its file list.
UNITS     ?= common intake nco ctl trk corr rep acq
ALL_UNITS := common intake nco rep corr trk acq ctl

BUILDS := default no_acq no_data no_vevl one_engine

MISSING_UNITS = $(foreach u,$(ALL_UNITS),$(if $(wildcard $(RTL_DIR)/$(u)/$(u).f),,$(u)))

# The interference mitigation front end is a block of its own with one file list. Each unit is
# checked with that list as its own top, and each build with the top lao_ifm_top.
IFM_UNITS  := regs in notch blank out
IFM_BUILDS := ifm_default ifm_min
IFM_LIST   := $(RTL_DIR)/ifm/ifm.f

# wrapper tops and parameter sets checked for the common unit
COMMON_TOPS := lao_fifo:-GDEPTH=4:-GWIDTH=10 lao_fifo:-GDEPTH=1024:-GWIDTH=16 \
               lao_ram_sp:-GDEPTH=256:-GWIDTH=256 lao_ram_sp:-GDEPTH=64:-GWIDTH=32 \
               lao_ram_1r1w:-GDEPTH=512:-GWIDTH=32 lao_ram_1r1w:-GDEPTH=32:-GWIDTH=1866 \
               lao_ram_1r1w:-GDEPTH=48:-GWIDTH=341 lao_ram_sp:-GDEPTH=1000:-GWIDTH=77

LINT_WAIVERS      := $(ROOT)/lint/waivers.vlt
UNIT_LINT_WAIVERS := $(ROOT)/lint/unit_waivers.vlt
VERILATOR_LINT    := $(VERILATOR) --lint-only -Wall
SLANG_LINT        := slang --allow-toplevel-iface-ports

# Lint reads the macro pin lists as empty boxes. Simulation reads the macro models of dv/macros.
MACRO_PINS = $(wildcard $(RTL_DIR)/macros/*.sv)
SIM_MACROS = -F $(ROOT)/dv/macros/macros.f

unit_files = $(MACRO_PINS) -F $(RTL_DIR)/common/common.f $(if $(filter common,$(1)),,-F $(RTL_DIR)/$(1)/$(1).f)

# TESTS
# Each dv/**/test.mk appends to TESTS and defines test-NAME. A test that builds all it needs in a
# folder of its own appends its name to TEST_OWN_BUILD as well, and starts without waiting for the
# shared builds.
TESTS :=
DV_RAM_BIND := $(ROOT)/dv/bind/lao_ram_chk.sv $(ROOT)/dv/bind/lao_ram_bind.sv
TEST_OWN_BUILD :=
DV_BIND := $(ROOT)/dv/bind/lao_fifo_chk.sv $(ROOT)/dv/bind/lao_intake_chk.sv \
           $(ROOT)/dv/bind/lao_bind_common.sv $(DV_RAM_BIND) \
           $(foreach u,nco rep corr trk acq ctl,$(ROOT)/dv/bind/lao_$(u)_chk.sv) \
           $(ROOT)/dv/bind/lao_ctl_cov.sv $(ROOT)/dv/bind/lao_plan_cov.sv \
           $(foreach u,nco rep corr trk acq ctl,$(ROOT)/dv/bind/lao_$(u)_bind.sv)
IFM_DV_BIND := $(sort $(wildcard $(ROOT)/dv/ifm/bind/lao_ifm_*_chk.sv)) \
               $(ROOT)/dv/ifm/bind/lao_ifm_bind.sv
include $(shell find $(ROOT)/dv -name test.mk | sort)
include $(ROOT)/dv/tests/review.mk
include $(ROOT)/dv/formal/formal.mk
include $(ROOT)/dv/coverage/coverage.mk

.PHONY: help lint lint-units lint-top lint-ifm elab elab-units elab-top elab-ifm test mutants mutants-lao mutants-ifm \
        mutant-build check-units clean

help:
	@echo "targets: lint test elab formal coverage mutants lint-units elab-units lint-ifm elab-ifm clean"
	@echo "tests: $(TESTS)"

# LINT
lint: lint-units lint-top lint-ifm

lint-units:
	@for u in $(UNITS); do \
	  if [ "$$u" = common ]; then \
	    for spec in $(COMMON_TOPS); do \
	      top=$${spec%%:*}; params=$$(echo "$${spec#*:}" | tr ':' ' '); \
	      echo "lint $$top $$params"; \
	      $(VERILATOR_LINT) $(LINT_WAIVERS) $(UNIT_LINT_WAIVERS) $(call unit_files,common) $$params --top-module $$top; \
	      $(SLANG_LINT) -q $(call unit_files,common) $$params --top $$top; \
	    done; \
	  else \
	    [ -f $(RTL_DIR)/$$u/$$u.f ] || { echo "lint: rtl/$$u/$$u.f is missing"; exit 1; }; \
	    echo "lint lao_$$u"; \
	    $(VERILATOR_LINT) $(LINT_WAIVERS) $(UNIT_LINT_WAIVERS) $(MACRO_PINS) -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/$$u/$$u.f --top-module lao_$$u; \
	    $(SLANG_LINT) -q $(MACRO_PINS) -F $(RTL_DIR)/common/common.f -F $(RTL_DIR)/$$u/$$u.f --top lao_$$u; \
	  fi; \
	done

lint-top: check-units
	@for b in $(BUILDS); do \
	  echo "lint build $$b"; \
	  $(VERILATOR_LINT) $(LINT_WAIVERS) $$(ls $(ROOT)/lint/build_$$b.vlt 2>/dev/null) \
	    $(MACRO_PINS) -F $(RTL_DIR)/builds/$$b.f --top-module lao_top; \
	  $(SLANG_LINT) -q $(MACRO_PINS) -F $(RTL_DIR)/builds/$$b.f --top lao_top; \
	done

lint-ifm:
	@for u in $(IFM_UNITS); do \
	  echo "lint lao_ifm_$$u"; \
	  $(VERILATOR_LINT) $(LINT_WAIVERS) $(UNIT_LINT_WAIVERS) -F $(IFM_LIST) --top-module lao_ifm_$$u; \
	  $(SLANG_LINT) -q -F $(IFM_LIST) --top lao_ifm_$$u; \
	done
	@for b in $(IFM_BUILDS); do \
	  echo "lint build $$b"; \
	  $(VERILATOR_LINT) $(LINT_WAIVERS) -F $(RTL_DIR)/ifm/builds/$$b.f --top-module lao_ifm_top; \
	  $(SLANG_LINT) -q -F $(RTL_DIR)/ifm/builds/$$b.f --top lao_ifm_top; \
	done

check-units:
	@if [ -n "$(strip $(MISSING_UNITS))" ]; then \
	  echo "whole-design check not run, units without a file list: $(strip $(MISSING_UNITS))"; exit 1; \
	fi

# SYNTHESIS LINT
elab: elab-units elab-top elab-ifm

elab-units:
	@for u in $(UNITS); do \
	  if [ "$$u" = common ]; then \
	    for spec in $(COMMON_TOPS); do \
	      top=$${spec%%:*}; params=$$(echo "$${spec#*:}" | tr ':' ' '); \
	      dir=$(BUILD)/elab/$$top$$(echo "$$params" | tr -d ' -'); \
	      mkdir -p $$dir; echo "-F $(RTL_DIR)/common/common.f" > $$dir/files.f; \
	      echo "elab $$top $$params"; \
	      $(call elab_lint,$$dir,$$dir/files.f,$$params,$$top) > /dev/null || { cat $$dir/elab.log; exit 1; }; \
	    done; \
	  else \
	    [ -f $(RTL_DIR)/$$u/$$u.f ] || { echo "elab: rtl/$$u/$$u.f is missing"; exit 1; }; \
	    dir=$(BUILD)/elab/$$u; mkdir -p $$dir; \
	    printf -- '-F %s\n-F %s\n' $(RTL_DIR)/common/common.f $(RTL_DIR)/$$u/$$u.f > $$dir/files.f; \
	    echo "elab lao_$$u"; \
	    $(call elab_lint,$$dir,$$dir/files.f,,lao_$$u) > /dev/null || { cat $$dir/elab.log; exit 1; }; \
	  fi; \
	done

elab-top: check-units
	@for b in $(BUILDS); do \
	  echo "elab build $$b"; \
	  $(call elab_lint,$(BUILD)/elab/$$b,$(RTL_DIR)/builds/$$b.f,) > /dev/null || { cat $(BUILD)/elab/$$b/elab.log; exit 1; }; \
	done

elab-ifm:
	@for u in $(IFM_UNITS); do \
	  echo "elab lao_ifm_$$u"; \
	  $(call elab_lint,$(BUILD)/elab/ifm_$$u,$(IFM_LIST),,lao_ifm_$$u) > /dev/null || \
	    { cat $(BUILD)/elab/ifm_$$u/elab.log; exit 1; }; \
	done
	@for b in $(IFM_BUILDS); do \
	  echo "elab build $$b"; \
	  $(call elab_lint,$(BUILD)/elab/$$b,$(RTL_DIR)/ifm/builds/$$b.f,,lao_ifm_top) > /dev/null || \
	    { cat $(BUILD)/elab/$$b/elab.log; exit 1; }; \
	done

# TEST SUMMARY
# Every registered test runs in its own build folder with its output in build/logs/, as a job of
# this make, so that tests share the job slots with the other targets. A test whose name is not in
# TEST_EARLY waits for the shared builds of TEST_PREREQS, which are made once in this make so that
# no two tests build the same binary. The target fails afterwards if any test failed.
TEST_PREREQS ?=
KNOWN_ISSUES := $(ROOT)/dv/known_issues.txt
TEST_LOCKS   := $(BUILD)/locks

# Tests that need none of TEST_PREREQS, longest first. TEST_LONGEST start even before the shared
# builds, and the other tests follow in TESTS order.
TEST_LONGEST ?= corr ctl
TEST_EARLY   ?= corr ctl acq acq-wrap acq-tracker acq-abort acq-stale rep trk trk-min nco ram corr-min intake fifo_ram \
                fifo_flops ctl-no-acq ctl-time-capture ctl-event-drops ctl-cancel-commit nco-one model
TEST_FREE  := $(TEST_EARLY) $(TEST_OWN_BUILD)
TEST_ORDER := $(filter $(TEST_FREE),$(TESTS)) $(filter-out $(TEST_FREE),$(TESTS))
TEST_RUNS  := $(addprefix run-test-,$(TEST_ORDER))

# A test holds its lock while it runs, so that a coverage refresh started by another make in the
# same build folder waits for it instead of clearing its folder.
test_locked = mkdir -p $(TEST_LOCKS) && flock $(TEST_LOCKS)/$(1).lock

.PHONY: test $(TEST_RUNS)
test: $(addprefix run-test-,$(filter $(TEST_LONGEST),$(TESTS))) $(TEST_PREREQS) $(TEST_RUNS)
	@for t in $(TESTS); do \
	  cat $(BUILD)/logs/$$t.result 2>/dev/null || echo "FAIL $$t"; \
	done > $(BUILD)/logs/summary.txt
	@passed=$$(grep -c '^PASS ' $(BUILD)/logs/summary.txt || true); \
	failed=0; known=0; \
	for t in $$(sed -n 's/^FAIL //p' $(BUILD)/logs/summary.txt); do \
	  echo "---- $$t (last lines of build/logs/$$t.log)"; tail -25 $(BUILD)/logs/$$t.log 2>/dev/null || true; \
	  reason=$$(sed -n "s/^test:$$t\t//p" $(KNOWN_ISSUES)); \
	  if [ -n "$$reason" ]; then known=$$((known + 1)); echo "known issue, $$t fails: $$reason"; \
	  else failed=$$((failed + 1)); fi; \
	done; \
	[ "$$known" -eq 0 ] || echo "$$known failing tests are listed in dv/known_issues.txt and not counted below"; \
	echo "$$passed passed, $$failed failed"; \
	[ "$$failed" -eq 0 ] && [ "$$passed" -gt 0 ]

$(TEST_RUNS): run-test-%:
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/$*.result
	@if $(call test_locked,$*) $(MAKE) --no-print-directory test-$* > $(BUILD)/logs/$*.log 2>&1; \
	then echo "PASS $*"; else echo "FAIL $*"; fi | tee $(BUILD)/logs/$*.result

# TEST_NEEDS_<test> names a build that only some tests share
$(addprefix run-test-,$(filter-out $(TEST_FREE),$(TESTS))): | $(TEST_PREREQS)
$(foreach t,$(TESTS),$(if $(TEST_NEEDS_$(t)),$(eval run-test-$(t): | $(TEST_NEEDS_$(t)))))

# MUTANTS
# mutant-build only compiles a mutated copy, so that a fault that breaks the build is told apart
# from one that a test kills.
MUTANT_UNIT ?= intake
MUTANT_TOP  ?= $(if $(filter common,$(MUTANT_UNIT)),lao_fifo,$(if $(filter ifm,$(MUTANT_UNIT)),lao_ifm_top,lao_$(MUTANT_UNIT)))

# The front end has a table of its own, drawn and run by the same scripts, beside the tracking
# block's.
mutants: mutants-lao mutants-ifm

mutants-lao:
	python3 $(ROOT)/dv/mutants/run.py --all

mutants-ifm:
	python3 $(ROOT)/dv/mutants/run.py --all --table $(ROOT)/dv/ifm/mutants/mutants.tsv

mutant-build:
	$(VERILATOR) --lint-only -Wno-fatal -Wno-lint -Wno-style \
	  $(if $(filter ifm,$(MUTANT_UNIT)),-F $(RTL_DIR)/ifm/builds/ifm_default.f,$(call unit_files,$(MUTANT_UNIT))) \
	  --top-module $(MUTANT_TOP)

clean:
	rm -rf $(BUILD)
