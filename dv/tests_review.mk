# =============================================================================
# tests_review.mk : design review cases of this release
# =============================================================================
# One simulation per case and build, test-review-<build>-<case>, on both layout
# builds. The cases that pass run in under four minutes each, and CI runs them
# on W64 layout; the W32 layout runs and the known failures are in the extended
# set only.

REVIEW_CASES := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_review.py)
REVIEW_TESTS := $(foreach build,$(TOP_BUILDS),$(addprefix test-review-$(build)-,$(REVIEW_CASES)))

define REVIEW_CASE_RULE
test-review-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) review_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top --module test_review \
	  --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/review_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(REVIEW_CASES),$(eval $(call REVIEW_CASE_RULE,$(build),$(case)))))

.PHONY: $(REVIEW_TESTS)

test-review-%: $(addprefix test-review-%-,$(REVIEW_CASES))
	@true

# -----------------------------------------------------------------------------
# CI and extended sets
# -----------------------------------------------------------------------------

REVIEW_FAILING :=
REVIEW_PASSING := $(filter-out $(REVIEW_FAILING),$(REVIEW_CASES))
REVIEW_CI      := $(addprefix test-review-w64_layout-,$(REVIEW_PASSING))

CI_TESTS       += $(REVIEW_CI)
EXTENDED_TESTS += $(filter-out $(REVIEW_CI),$(REVIEW_TESTS))

# -----------------------------------------------------------------------------
# Walked lane work beside key switching
# -----------------------------------------------------------------------------
# test-review-<build>-<case> as above, from dv/tests/test_review_lanes.py. The
# known failures are listed in REVIEW_LANES_FAILING and run in the extended set
# only.

REVIEW_LANES_CASES := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_review_lanes.py)
REVIEW_LANES_TESTS := $(foreach build,$(TOP_BUILDS),$(addprefix test-review-$(build)-,$(REVIEW_LANES_CASES)))

define REVIEW_LANES_RULE
test-review-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) review_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top --module test_review_lanes \
	  --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/review_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(REVIEW_LANES_CASES),$(eval $(call REVIEW_LANES_RULE,$(build),$(case)))))

.PHONY: $(REVIEW_LANES_TESTS)

test-review-lanes-%: $(addprefix test-review-%-,$(REVIEW_LANES_CASES))
	@true

REVIEW_LANES_FAILING := test_lanes_engine_backlog
REVIEW_LANES_CI      := $(addprefix test-review-w64_layout-,$(filter-out $(REVIEW_LANES_FAILING),$(REVIEW_LANES_CASES)))

CI_TESTS       += $(REVIEW_LANES_CI)
EXTENDED_TESTS += $(filter-out $(REVIEW_LANES_CI),$(REVIEW_LANES_TESTS))
