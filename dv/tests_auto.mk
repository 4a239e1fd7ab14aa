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

# Every layout case runs in CI on both layout builds, the full-size case in make test-full only.
CI_TESTS       += $(AUTO_TESTS)
EXTENDED_TESTS += $(AUTO_FULL_RUNS)
