# =============================================================================
# tests_behz.mk : int forms of modup and tqscale, top-level targets
# =============================================================================
# One simulation per case and build, test-behz-<build>-<case>. The two target
# cases need the full-size builds and run through perf-behz-w64 and
# perf-behz-w32 alone, outside CI.

BEHZ_CASES  := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_behz.py)
BEHZ_FULL   := test_behz_perf_modup test_behz_perf_tqscale
BEHZ_LAYOUT := $(filter-out $(BEHZ_FULL),$(BEHZ_CASES))
BEHZ_TESTS  := $(foreach build,$(TOP_BUILDS),$(addprefix test-behz-$(build)-,$(BEHZ_LAYOUT)))
BEHZ_PERF   := $(foreach build,$(FULL_BUILDS),$(addprefix test-behz-$(build)-,$(BEHZ_FULL)))

# build, case, step limit in seconds
define BEHZ_CASE_RULE
test-behz-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_STEP_LIMIT=$(3) $$(STEP) behz_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top \
	  --module test_behz --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) \
	  --pythonpath dv/tests --pythonpath dv/model --build $$(BUILD_DIR)/behz_$(1)_$(2) --tag $(1) \
	  $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(BEHZ_LAYOUT),$(eval $(call BEHZ_CASE_RULE,$(build),$(case),2400))))
# the full-size builds simulate at 40 to 85 cycles per second
$(foreach build,$(FULL_BUILDS),$(foreach case,$(BEHZ_FULL),$(eval $(call BEHZ_CASE_RULE,$(build),$(case),7200))))

.PHONY: $(BEHZ_TESTS) $(BEHZ_PERF) test-behz-w64_layout test-behz-w32_layout perf-behz-w64 perf-behz-w32

test-behz-w64_layout: $(addprefix test-behz-w64_layout-,$(BEHZ_LAYOUT))
	@true

test-behz-w32_layout: $(addprefix test-behz-w32_layout-,$(BEHZ_LAYOUT))
	@true

# modup int of c = 2 and tqscale int of c = 3 at N = 2^12, 6 Q, 2 P and 7 A primes, from issue to retirement
perf-behz-w64 perf-behz-w32: perf-behz-%:
	-@$(MAKE) --no-print-directory -k $(addprefix test-behz-$*-,$(BEHZ_FULL))
	@grep -h "cycles from issue to retirement" $(patsubst %,build/logs/behz_$*_%.log,$(BEHZ_FULL)) || \
	  { echo "perf-behz-$*: no figure in the logs"; exit 1; }
	@! grep -l "FAILED\|known failure" $(patsubst %,build/logs/behz_$*_%.log,$(BEHZ_FULL))

# the cover-point case also runs on W32 layout in CI, for the W32 points of the int forms
BEHZ_CI_W32    := test-behz-w32_layout-test_behz_cover_shapes
CI_TESTS       += $(addprefix test-behz-w64_layout-,$(BEHZ_LAYOUT)) $(BEHZ_CI_W32)
EXTENDED_TESTS += $(filter-out $(BEHZ_CI_W32),$(addprefix test-behz-w32_layout-,$(BEHZ_LAYOUT))) $(BEHZ_PERF)
