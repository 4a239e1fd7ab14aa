# =============================================================================
# tests_errors.mk : error-heavy random stream targets
# =============================================================================
# One target per seed and layout build, test-err-<build>-<test>. CI runs the
# first seed on W64 layout and keyed seed 6 on W32 layout; make test-seeds and
# make test-full run the others.

ERR_CASES := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_errors.py)
ERR_TESTS := $(foreach build,$(TOP_BUILDS),$(addprefix test-err-$(build)-,$(ERR_CASES)))

define ERR_CASE_RULE
test-err-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) err_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top --module test_errors \
	  --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/err_$(1)_$(2) $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(ERR_CASES),$(eval $(call ERR_CASE_RULE,$(build),$(case)))))

.PHONY: $(ERR_TESTS)

test-err-%: $(addprefix test-err-%-,$(ERR_CASES))
	@true

ERR_KEYED := $(foreach case,$(ERR_CASES),$(if $(findstring _keyed,$(case)),$(case)))
ERR_CI    := test-err-w64_layout-$(firstword $(ERR_CASES)) test-err-w64_layout-test_errors_skips_before_ksw

CI_TESTS       += $(ERR_CI)
EXTENDED_TESTS += $(filter-out $(ERR_CI),$(ERR_TESTS))

test-seeds: $(filter-out $(ERR_CI),$(ERR_TESTS))
