ACCEPT_BUILDS := default no_acq no_data no_vevl one_engine
ACCEPT_RANGE  := $(addprefix accept-range-,$(ACCEPT_BUILDS))
ACCEPT_TESTS  := accept-jitter accept-sidepeak accept-load accept-acq $(ACCEPT_RANGE)
TESTS += $(ACCEPT_TESTS)

# build each test runs on
ACCEPT_BUILD_accept-jitter   := one_engine
ACCEPT_BUILD_accept-sidepeak := one_engine
ACCEPT_BUILD_accept-load     := default
ACCEPT_BUILD_accept-acq      := one_engine
$(foreach b,$(ACCEPT_BUILDS),$(eval ACCEPT_BUILD_accept-range-$(b) := $(b)))

# plusargs that tell the harness its build parameters
ACCEPT_PLUSARGS_default    :=
ACCEPT_PLUSARGS_no_acq     := +acq=0
ACCEPT_PLUSARGS_no_data    := +data_taps=0
ACCEPT_PLUSARGS_no_vevl    := +vevl_taps=0
ACCEPT_PLUSARGS_one_engine := +engines=1
ACCEPT_PLUSARGS_one_engine_no_acq := +engines=1 +acq=0

# HARNESS BUILDS
ACCEPT_DIR    := $(ROOT)/dv/accept
ACCEPT_CPP    := $(wildcard $(ROOT)/dv/tb/*.cpp) $(wildcard $(ACCEPT_DIR)/*.cpp)
ACCEPT_MODEL  := $(ROOT)/dv/model/lao_model.cpp $(ROOT)/dv/model/lao_loop_model.cpp \
                 $(ROOT)/dv/model/lao_acq_model.cpp \
                 $(ROOT)/dv/model/lao_float.cpp $(ROOT)/dv/gen/lao_codes.cpp \
                 $(ROOT)/dv/gen/lao_siggen.cpp
ACCEPT_CFLAGS := -CFLAGS "-std=c++17 -O2 -I$(ROOT)/sw -I$(ROOT)/dv/tb -I$(ROOT)/dv/tests \
                 -I$(ROOT)/dv/model -I$(ROOT)/dv/gen -I$(ACCEPT_DIR)"
ACCEPT_VFLAGS := -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
ACCEPT_DEPS   := $(wildcard $(RTL_DIR)/*.f $(RTL_DIR)/*/*.f $(RTL_DIR)/*/*.sv $(ROOT)/dv/bind/*.sv \
                   $(ROOT)/dv/macros/* \
                   $(ROOT)/dv/tb/* $(ROOT)/dv/tests/*.h $(ROOT)/dv/model/lao_* $(ROOT)/dv/gen/* \
                   $(ACCEPT_DIR)/*.cpp $(ACCEPT_DIR)/*.h $(ROOT)/sw/lao_regs.h)

accept_tb = $(BUILD)/accept/tb-$(1)/Vlao_top

define accept_harness
$(call accept_tb,$(1)): $(ACCEPT_DEPS)
	rm -rf $(BUILD)/accept/tb-$(1)
	$$(call sim_cpp_build,$(BUILD)/accept/tb-$(1),lao_top,$(ACCEPT_VFLAGS) $(ACCEPT_CFLAGS) \
	  $(SIM_MACROS) -F $(RTL_DIR)/builds/$(1).f $(DV_BIND) $(ROOT)/dv/bind/lao_acq_hook.sv $(ACCEPT_CPP) \
	  $(ACCEPT_MODEL))
endef
$(foreach b,$(ACCEPT_BUILDS),$(eval $(call accept_harness,$(b))))

# built once before the registered tests run in parallel
TEST_PREREQS += $(foreach b,$(ACCEPT_BUILDS),$(call accept_tb,$(b)))

# RELEASE HARNESS
# The release-length runs take a build without the bound checkers and cover collection, whose
# properties the registered tests check on every cycle, and with zero rather than random initial
# state. The acquisition hook stays, because the acquisition model takes the capture time from it.
# Every dump, measurement and acquisition record is still compared with the models.
# one_engine_no_acq serves joint tracking and side-peak recovery, which need no acquisition engine.
RELEASE_BUILDS       := $(ACCEPT_BUILDS) one_engine_no_acq
RELEASE_BUILD_accept-jitter   := one_engine_no_acq
RELEASE_BUILD_accept-sidepeak := one_engine_no_acq
RELEASE_FILES_one_engine_no_acq := -F $(RTL_DIR)/builds/one_engine.f -GACQ_EN=0
$(foreach b,$(ACCEPT_BUILDS),$(eval RELEASE_FILES_$(b) := -F $(RTL_DIR)/builds/$(b).f))
RELEASE_CFLAGS := -CFLAGS "-std=c++17 -O2 $(RELEASE_DEBUG) -I$(ROOT)/sw -I$(ROOT)/dv/tb -I$(ROOT)/dv/tests \
                  -I$(ROOT)/dv/model -I$(ROOT)/dv/gen -I$(ACCEPT_DIR)"
RELEASE_VFLAGS := -Wno-fatal -Wno-lint -Wno-style -O3

release_tb = $(BUILD)/accept/rel-$(1)-$(RELEASE_SIM)/Vlao_top

define release_harness
$(call release_tb,$(1)): $(ACCEPT_DEPS)
	rm -rf $(BUILD)/accept/rel-$(1)-$(RELEASE_SIM)
	$$(call release_cpp_build,$(BUILD)/accept/rel-$(1)-$(RELEASE_SIM),lao_top,$(RELEASE_VFLAGS) \
	  $(RELEASE_CFLAGS) $(SIM_MACROS) $(RELEASE_FILES_$(1)) $(ROOT)/dv/bind/lao_acq_hook.sv \
	  $(ACCEPT_CPP) $(ACCEPT_MODEL))

.PHONY: release-tb-$(1)
release-tb-$(1): $(call release_tb,$(1))
endef
$(foreach b,$(RELEASE_BUILDS),$(eval $(call release_harness,$(b))))

# RUNS
# The registered tests run the shortened scenarios. ACCEPT_LENGTH=full runs the release length,
# which takes hours and is left to accept-full.
ACCEPT_LENGTH  ?= short
ACCEPT_SEED    ?= 1
ACCEPT_TIMEOUT ?= $(if $(filter full,$(ACCEPT_LENGTH)),172800,$(SIM_TIMEOUT))
ACCEPT_OUT     := $(if $(filter full,$(ACCEPT_LENGTH)),$(BUILD)/accept-full,$(BUILD))

# harness of a test at the chosen length
ACCEPT_FULL := $(filter full,$(ACCEPT_LENGTH))
length_build = $(if $(ACCEPT_FULL),$(or $(RELEASE_BUILD_$(1)),$(ACCEPT_BUILD_$(1))),$(ACCEPT_BUILD_$(1)))
length_tb    = $(if $(ACCEPT_FULL),$(call release_tb,$(call length_build,$(1))),$(call accept_tb,$(ACCEPT_BUILD_$(1))))

# accept_run(TEST)
define accept_run
	rm -rf $(ACCEPT_OUT)/$(1) && mkdir -p $(ACCEPT_OUT)/$(1)
	cd $(ACCEPT_OUT)/$(1) && begin=$$(date +%s) && timeout $(ACCEPT_TIMEOUT) $(call length_tb,$(1)) \
	  +test=$(1) +seed=$(ACCEPT_SEED) +length=$(ACCEPT_LENGTH) +verilator+seed+$(ACCEPT_SEED) \
	  +verilator+rand+reset+2 $(ACCEPT_PLUSARGS_$(call length_build,$(1))) 2>&1 | tee run.log && \
	  echo "elapsed $$(( $$(date +%s) - begin )) s" | tee -a run.log
	grep -q '^PASS $(1) ' $(ACCEPT_OUT)/$(1)/run.log
endef

define accept_test
.PHONY: test-$(1)
test-$(1): $(call length_tb,$(1))
	$$(call accept_run,$(1))
endef
$(foreach t,$(ACCEPT_TESTS),$(eval $(call accept_test,$(t))))

# RELEASE LENGTH
# Every acceptance scenario at full length on the RTL. Not part of TESTS. The single-process
# scenarios run ACCEPT_JOBS at a time, then joint tracking and aided acquisition run their own
# processes side by side. Every part runs even when an earlier one fails, and the target fails if
# any did.
.PHONY: accept-full
accept-full: $(foreach b,$(RELEASE_BUILDS),$(call release_tb,$(b)))
	@mkdir -p $(BUILD)/accept-full
	@printf '%s\n' $(filter-out accept-acq accept-jitter,$(ACCEPT_TESTS)) | xargs -P $(ACCEPT_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory ACCEPT_LENGTH=full test-{} > $(BUILD)/accept-full/{}.log 2>&1 \
	   && echo "PASS {}" || echo "FAIL {}"' | tee $(BUILD)/accept-full/summary.txt
	@failed=$$(sed -n 's/^FAIL //p' $(BUILD)/accept-full/summary.txt | tr '\n' ' '); \
	$(MAKE) --no-print-directory accept-jitter-full || failed="$$failed accept-jitter"; \
	$(MAKE) --no-print-directory accept-acq-full || failed="$$failed accept-acq"; \
	[ -z "$$(echo $$failed)" ] || { echo "accept-full failed: $$failed"; exit 1; }

# AIDED ACQUISITION AT RELEASE LENGTH
# 50 trials with the signal and 50 without, in batches of ACQ_FULL_BATCH trial pairs, one process
# per batch and ACCEPT_JOBS at a time. A batch that fails its checks or does not finish fails the
# target, and so does a count short of 45 detections or above 2 false detections.
ACCEPT_JOBS    ?= 3
ACQ_FULL_PAIRS := 50
ACQ_FULL_BATCH ?= 2
ACQ_FULL_TIMEOUT ?= 172800
ACQ_FULL_DIR   := $(BUILD)/accept-full/accept-acq

.PHONY: accept-acq-full
accept-acq-full: $(call release_tb,one_engine)
	rm -rf $(ACQ_FULL_DIR) && mkdir -p $(ACQ_FULL_DIR)
	seq 0 $(ACQ_FULL_BATCH) $$(($(ACQ_FULL_PAIRS) - 1)) | xargs -P $(ACCEPT_JOBS) -I{} sh -c \
	  'mkdir -p $(ACQ_FULL_DIR)/batch-{} && cd $(ACQ_FULL_DIR)/batch-{} && \
	   timeout $(ACQ_FULL_TIMEOUT) $(call release_tb,one_engine) +test=accept-acq +seed=$(ACCEPT_SEED) \
	   +length=full +first={} +count=$(ACQ_FULL_BATCH) +verilator+seed+$(ACCEPT_SEED) \
	   +verilator+rand+reset+2 $(ACCEPT_PLUSARGS_one_engine) > run.log 2>&1; \
	   grep "^PASS accept-acq\|^FAIL accept-acq" run.log || echo "FAIL accept-acq batch {} ended without a verdict"'
	@cd $(ACQ_FULL_DIR) && cat batch-*/run.log | grep '^ACQ-TRIAL ' | sort -n -k2 > trials.txt; \
	batches=$$(ls -d batch-* | wc -l); passed=$$(grep -l '^PASS accept-acq ' batch-*/run.log | wc -l); \
	present=$$(grep -c ' present ' trials.txt || true); absent=$$(grep -c ' absent ' trials.txt || true); \
	detected=$$(grep -c ' present detected$$' trials.txt || true); \
	false=$$(grep -c ' absent \(detected\|misplaced\)$$' trials.txt || true); \
	echo "accept-acq-full: $$passed of $$batches batches passed, $$detected of $$present detected, $$false false detections in $$absent signal-absent runs" | tee summary.txt; \
	[ "$$passed" -eq "$$batches" ] && [ "$$present" -eq $(ACQ_FULL_PAIRS) ] && [ "$$absent" -eq $(ACQ_FULL_PAIRS) ] && \
	  [ "$$detected" -ge 45 ] && [ "$$false" -le 2 ]

# Use case 1 at release length: one process per level and seed, ACCEPT_JOBS at a time, then the
# 8-seed figures of both levels against the 1 dB bound. Every run also checks its dumps,
# measurements and lock events bit-exactly against the fixed-point model.
JITTER_FULL_LEVELS := 45 35
JITTER_FULL_SEEDS  := 1 2 3 4 5 6 7 8
JITTER_FULL_DIR    := $(BUILD)/accept-full/accept-jitter
JITTER_FULL_TIMEOUT ?= 172800

.PHONY: accept-jitter-full
accept-jitter-full: $(call release_tb,one_engine_no_acq)
	rm -rf $(JITTER_FULL_DIR) && mkdir -p $(JITTER_FULL_DIR)
	for c in $(JITTER_FULL_LEVELS); do for s in $(JITTER_FULL_SEEDS); do echo "$$c $$s"; done; done | \
	  xargs -P $(ACCEPT_JOBS) -L 1 sh -c 'dir=$(JITTER_FULL_DIR)/cn0-$$0-seed-$$1; mkdir -p $$dir && cd $$dir && \
	    begin=$$(date +%s); \
	    timeout $(JITTER_FULL_TIMEOUT) $(call release_tb,one_engine_no_acq) +test=accept-jitter +seed=$$1 +length=full \
	      +jitter_cn0=$$0 +jitter_seed=$$1 +verilator+seed+$$1 +verilator+rand+reset+2 \
	      $(ACCEPT_PLUSARGS_one_engine_no_acq) > run.log 2>&1; \
	    echo "elapsed $$(( $$(date +%s) - begin )) s" >> run.log; true'
	$(ROOT)/dv/accept/jitter_combine.py 8 $(JITTER_FULL_DIR)/*/run.log | tee $(JITTER_FULL_DIR)/jitter.log
	grep -q '^PASSED$$' $(JITTER_FULL_DIR)/jitter.log

# SPEED OF THE RELEASE HARNESS
# Cycles per second of the harness that runs joint tracking at release length, on the shortened
# joint-tracking run, which must pass. RELEASE_SIM selects the simulator.
SPEED_DIR := $(BUILD)/accept-speed-$(RELEASE_SIM)

.PHONY: accept-speed
accept-speed: $(call release_tb,one_engine_no_acq)
	rm -rf $(SPEED_DIR) && mkdir -p $(SPEED_DIR)
	cd $(SPEED_DIR) && TIMEFORMAT='%R %U' && \
	  { time $(call release_tb,one_engine_no_acq) +test=accept-jitter +seed=1 +length=short \
	    $(ACCEPT_PLUSARGS_one_engine_no_acq) > run.log 2>&1; } 2> time.txt
	@cd $(SPEED_DIR) && cycles=$$(sed -n 's/^PASS accept-jitter seed 1, \([0-9]*\) cycles$$/\1/p' run.log) && \
	  [ -n "$$cycles" ] && read wall cpu < time.txt && \
	  awk -v c=$$cycles -v w=$$wall -v u=$$cpu -v s=$(RELEASE_SIM) 'BEGIN { printf \
	    "accept-speed %s: %d cycles in %.1f s wall, %.1f s CPU: %.0f cycles per second of wall clock, %.0f of CPU\n", \
	    s, c, w, u, c / w, c / u }' | tee speed.txt
