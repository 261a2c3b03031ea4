REVIEW_TESTS := top-review-side-narrow top-review-align top-review-sync top-review-stale \
                top-review-sync-range top-review-cycles top-review-meas-pair top-review-mode-doppler \
                top-review-drift top-review-rates top-review-handoff-release top-review-acq-cancel \
                top-review-cancel top-review-slew
REVIEW_TESTS += top-review-handoff-late top-review-handoff-retunes top-review-cmd-strobe
REVIEW_TESTS += top-review-tload-acq top-review-tload-start
REVIEW_TESTS += top-review-acq-abort
TESTS += $(REVIEW_TESTS)

# These tests are built into the top harness of dv/tests/test.mk and run like its tests. The
# harness path is spelled out here so that the fragment can be read before or after that one.
REVIEW_TB = $(if $(TOP_TB_DIR),$(TOP_TB_DIR),$(BUILD)/top-tb-$(or $(TOP_TB_BUILD),default))/Vlao_top

# review tests whose coverage data joins make coverage
REVIEW_COV_TESTS := top-review-side-narrow top-review-sync top-review-cancel \
                    top-review-handoff-release top-review-stale top-review-slew

define review_test
.PHONY: test-$(1) cover-$(1)
test-$(1): $(REVIEW_TB)
	$$(call top_run,$(REVIEW_TB),$(BUILD)/$(1),$(1),)

cover-$(1): $$(TOP_COV_DIR)/Vlao_top
	$$(call top_run,$$(TOP_COV_DIR)/Vlao_top,$(BUILD)/$(1)-cov,$(1),+verilator+coverage+file+coverage.dat)
endef

$(foreach t,$(REVIEW_TESTS),$(eval $(call review_test,$(t))))

# loss of lock and a command on the commit of the one in flight, both under coverage
COVER_POINT_TESTS := top-cover-loss top-cover-cancel
TESTS            += $(COVER_POINT_TESTS)
REVIEW_COV_TESTS += $(COVER_POINT_TESTS)
$(foreach t,$(COVER_POINT_TESTS),$(eval $(call review_test,$(t))))

# ACQUISITION SCENARIOS ON ONE ENGINE
# The added drift and rate searches run on a one-engine build of the top harness, which simulates
# about five times faster than the default build.
REVIEW_ONE_TESTS := top-review-drift-4 top-review-drift-30 top-review-rates-20 top-review-rates-41 \
                    top-review-rates-80 top-review-rates-82
REVIEW_ONE_TESTS += top-review-code-eval
REVIEW_ONE_TESTS += top-review-side-weak
REVIEW_ONE_TESTS += top-review-wipe-meas top-review-wipe-retune
REVIEW_ONE_TESTS += top-review-acq-cancel-handoff
TESTS += $(REVIEW_ONE_TESTS)

REVIEW_ONE_DIR := $(BUILD)/top-tb-review-one_engine
TEST_PREREQS   += $(REVIEW_ONE_DIR)/Vlao_top

$(REVIEW_ONE_DIR)/Vlao_top: $(TOP_TB_DEPS)
	rm -rf $(REVIEW_ONE_DIR)
	$(call sim_cpp_build,$(REVIEW_ONE_DIR),lao_top,-CFLAGS -O1 $(TOP_TB_VFLAGS) $(TOP_TB_CFLAGS) \
	  $(SIM_MACROS) -F $(RTL_DIR)/builds/one_engine.f $(DV_BIND) $(ROOT)/dv/bind/lao_acq_hook.sv \
	  $(TOP_TB_CPP) $(TOP_TB_MODEL))

define review_one_test
.PHONY: test-$(1)
test-$(1): $(REVIEW_ONE_DIR)/Vlao_top
	$$(call top_run,$(REVIEW_ONE_DIR)/Vlao_top,$(BUILD)/$(1),$(1),+engines=1)
endef

$(foreach t,$(REVIEW_ONE_TESTS),$(eval $(call review_one_test,$(t))))
