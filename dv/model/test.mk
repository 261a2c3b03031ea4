TESTS += model

MODEL_DIR      := $(ROOT)/dv/model
MODEL_GEN_DIR  := $(ROOT)/dv/gen
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR) -I$(MODEL_GEN_DIR)
MODEL_SOURCES  := $(MODEL_GEN_DIR)/lao_codes.cpp $(MODEL_GEN_DIR)/lao_siggen.cpp \
                  $(MODEL_DIR)/lao_model.cpp $(MODEL_DIR)/lao_loop_model.cpp $(MODEL_DIR)/lao_float.cpp \
                  $(MODEL_DIR)/lao_acq_model.cpp
MODEL_CHECKS   := selftest selftest_loop

# host compiler only, no simulator involved
.PHONY: test-model
test-model:
	rm -rf $(BUILD)/model/selftest*
	mkdir -p $(BUILD)/model
	for check in $(MODEL_CHECKS); do \
	  $(CXX) $(MODEL_CXXFLAGS) $(MODEL_SOURCES) $(MODEL_DIR)/$$check.cpp -o $(BUILD)/model/$$check; \
	done
	for check in $(MODEL_CHECKS); do \
	  (cd $(BUILD)/model && timeout $(SIM_TIMEOUT) ./$$check 2>&1 | tee $$check.log); \
	  grep -q '^PASSED$$' $(BUILD)/model/$$check.log; \
	done

# Code-phase jitter of the fixed-point loop against the floating-point tracker on the same samples,
# joint pilot tracking at 120 Msps. Long, so not part of TESTS. JITTER_SETTLE > 0 starts the
# measurement after that many dumps instead of at the lock report.
JITTER_SEEDS  ?= 8
JITTER_DUMPS  ?= 300
JITTER_SETTLE ?= 0
MODEL_JOBS    ?= 2

.PHONY: model-jitter
model-jitter:
	mkdir -p $(BUILD)/model/jitter
	$(CXX) $(MODEL_CXXFLAGS) -pthread $(MODEL_SOURCES) $(MODEL_DIR)/jitter.cpp -o $(BUILD)/model/jitter/jitter
	cd $(BUILD)/model/jitter && ./jitter $(JITTER_SEEDS) $(JITTER_DUMPS) $(JITTER_SETTLE) $(MODEL_JOBS) 2>&1 | tee jitter.log
	grep -q '^PASSED$$' $(BUILD)/model/jitter/jitter.log

# Lock detection with the reset settings: joint pilot runs at 45 and 35 dB-Hz, noise alone and
# starts on the nearest full-band side peak at 45, 40 and 35 dB-Hz, on the fixed-point loop. Long,
# so not part of TESTS.
LOCK_SEEDS        ?= 8
LOCK_SIGNAL_DUMPS ?= 160
LOCK_NOISE_DUMPS  ?= 200
LOCK_SIDE_DUMPS   ?= 100
LOCK_BOUND        ?= 64
LOCK_WEAK_DUMPS   ?= 1100
LOCK_WEAK_BOUND   ?= 1024
LOCK_WEAK_SIDE    ?= 20
LOCK_RATE         ?= 120e6
LOCK_CASES        ?= all
LOCK_DIR          ?= $(BUILD)/model/lock

.PHONY: model-lock
model-lock:
	mkdir -p $(LOCK_DIR)
	$(CXX) $(MODEL_CXXFLAGS) -pthread $(MODEL_SOURCES) $(MODEL_DIR)/lock.cpp -o $(LOCK_DIR)/lock
	cd $(LOCK_DIR) && ./lock $(LOCK_SEEDS) $(LOCK_SIGNAL_DUMPS) $(LOCK_NOISE_DUMPS) $(LOCK_SIDE_DUMPS) \
	  $(MODEL_JOBS) $(LOCK_BOUND) $(LOCK_WEAK_DUMPS) $(LOCK_WEAK_BOUND) $(LOCK_WEAK_SIDE) $(LOCK_RATE) $(LOCK_CASES) \
	  2>&1 | tee lock.log
	grep -q '^PASSED$$' $(LOCK_DIR)/lock.log

# Detection and false detection of aided acquisition at 42 dB-Hz against the number of noncoherent
# steps, on the bit-exact acquisition model with the release window (1,024 delays, 8 bins of 125 Hz,
# 120 Msps through both halfband stages). Each step count runs on the same ACQ_CURVE_TRIALS signals
# with and without the searched code. Long, so not part of TESTS.
ACQ_CURVE_COHERENT ?= 4
ACQ_CURVE_TRIALS   ?= 1000
ACQ_CURVE_STEPS    ?= 3 4 5 6

.PHONY: model-acq-curve
model-acq-curve:
	mkdir -p $(BUILD)/model/acq-curve
	$(CXX) $(MODEL_CXXFLAGS) -O3 -pthread -I$(ROOT)/sw $(MODEL_SOURCES) $(MODEL_DIR)/acq_curve.cpp \
	  -o $(BUILD)/model/acq-curve/acq_curve
	cd $(BUILD)/model/acq-curve && ./acq_curve $(ACQ_CURVE_COHERENT) $(ACQ_CURVE_TRIALS) $(MODEL_JOBS) \
	  $(ACQ_CURVE_STEPS) 2>&1 | tee curve.log
	grep -q '^PASSED$$' $(BUILD)/model/acq-curve/curve.log
