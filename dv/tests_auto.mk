# =============================================================================
# tests_auto.mk : automorphism test targets
# =============================================================================

AUTO_CASES := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_auto.py)

# the full-size case runs on the full-size builds only, outside CI
AUTO_FULL      := test_auto_full_n16
AUTO_LAYOUT    := $(filter-out $(AUTO_FULL),$(AUTO_CASES))
AUTO_TESTS     := $(foreach build,$(TOP_BUILDS),$(addprefix test-auto-$(build)-,$(AUTO_LAYOUT)))
AUTO_FULL_RUNS := test-auto-w64-$(AUTO_FULL) test-auto-w32-$(AUTO_FULL)

.PHONY: $(AUTO_TESTS) $(AUTO_FULL_RUNS)

# build, test, step limit in seconds
define AUTO_CASE_RULE
test-auto-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_STEP_LIMIT=$(3) $$(STEP) auto_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top --module test_auto \
	  --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/auto_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

# The full-size builds simulate at under a hundred cycles per second, so their case gets a day
$(foreach build,$(TOP_BUILDS),$(foreach case,$(AUTO_LAYOUT),$(eval $(call AUTO_CASE_RULE,$(build),$(case),2400))))
$(foreach build,w64 w32,$(eval $(call AUTO_CASE_RULE,$(build),$(AUTO_FULL),86400)))

test-auto-%: $(addprefix test-auto-%-,$(AUTO_LAYOUT))
	@true

# the exponent sweep at one ring dimension, e.g. test-auto-w64_layout-exponents-10
AUTO_SIZES := $(foreach build,$(TOP_BUILDS),$(foreach n,10 11 12,test-auto-$(build)-exponents-$(n)))

define AUTO_SIZE_RULE
test-auto-$(1)-exponents-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_STEP_LIMIT=2400 RP_AUTO_LOG_N=$(2) $$(STEP) auto_$(1)_exponents_$(2) \
	  $$(SIM_RUN) --top rp_tb_top --module test_auto --testcase test_auto_exponents -f dv/tb/rp_tb.f \
	  --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests --pythonpath dv/model \
	  --build $$(BUILD_DIR)/auto_$(1)_exponents_$(2) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach n,10 11 12,$(eval $(call AUTO_SIZE_RULE,$(build),$(n)))))

.PHONY: $(AUTO_SIZES)

# Every layout case runs in CI once, on W32 layout, which the coverage share takes; the W64
# permutation network is checked by test-auto-unit-w64_layout, and the coefficient-domain case
# also runs on W64 layout for its cover point. The exponent sweep runs at N = 2^10 only, because
# the whole sweep takes about half an hour; the rest is in make test-full.
AUTO_CI        := $(filter test-auto-w32_layout-%,$(filter-out %-test_auto_exponents,$(AUTO_TESTS))) \
                  test-auto-w64_layout-test_auto_coefficient_domain \
                  test-auto-w64_layout-exponents-10 test-auto-w32_layout-exponents-10
CI_TESTS       += $(AUTO_CI)
EXTENDED_TESTS += $(filter-out $(AUTO_CI),$(AUTO_TESTS)) $(AUTO_FULL_RUNS)
