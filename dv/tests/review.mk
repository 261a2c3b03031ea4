REVIEW_TESTS := top-review-side-narrow top-review-align top-review-sync top-review-stale \
                top-review-sync-range top-review-cycles top-review-meas-pair top-review-mode-doppler \
                top-review-drift top-review-rates top-review-handoff-release top-review-acq-cancel \
                top-review-cancel
TESTS += $(REVIEW_TESTS)

# These tests are built into the top harness of dv/tests/test.mk and run like its tests. The
# harness path is spelled out here so that the fragment can be read before or after that one.
REVIEW_TB = $(if $(TOP_TB_DIR),$(TOP_TB_DIR),$(BUILD)/top-tb-$(or $(TOP_TB_BUILD),default))/Vlao_top

define review_test
.PHONY: test-$(1)
test-$(1): $(REVIEW_TB)
	$$(call top_run,$(REVIEW_TB),$(BUILD)/$(1),$(1),)
endef

$(foreach t,$(REVIEW_TESTS),$(eval $(call review_test,$(t))))
