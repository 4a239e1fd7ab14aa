# =============================================================================
# tests_klss.mk : decomposed-key test targets
# =============================================================================
# One simulation per case and build, test-klss-<build>-<case>. W64 layout holds
# 32 limbs at N = 2^10 and W32 layout 64, so the cases with d >= 2 and a cut
# digit, an auto with c = 3, and those that need a second or third set run on
# W32 layout alone. K' above 127 needs the primes of a full-size build, and the
# ksw target shape the scratchpad of one. perf-klss-w64 holds the target-shape
# run. CI runs the share in KLSS_CI, and make test-full runs the rest.

KLSS_CASES  := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_klss.py)
KLSS_FULL   := test_klss_record_wide test_klss_target
KLSS_W32    := test_klss_auto_c3_coef test_klss_every_level_dnum2 test_klss_beside_sets test_klss_n_change
KLSS_LAYOUT := $(filter-out $(KLSS_FULL) $(KLSS_W32),$(KLSS_CASES))
KLSS_TESTS  := $(foreach build,$(TOP_BUILDS),$(addprefix test-klss-$(build)-,$(KLSS_LAYOUT))) \
               $(addprefix test-klss-w32_layout-,$(KLSS_W32))
KLSS_FULL_RUNS := $(addprefix test-klss-,$(addsuffix -$(KLSS_FULL),$(FULL_BUILDS)))

# build, case, step limit in seconds
define KLSS_CASE_RULE
test-klss-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_STEP_LIMIT=$(3) $$(STEP) klss_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top \
	  --module test_klss --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) \
	  --pythonpath dv/tests --pythonpath dv/model --build $$(BUILD_DIR)/klss_$(1)_$(2) --tag $(1) \
	  $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(KLSS_LAYOUT),$(eval $(call KLSS_CASE_RULE,$(build),$(case),2400))))
$(foreach case,$(KLSS_W32),$(eval $(call KLSS_CASE_RULE,w32_layout,$(case),2400)))
# only record reads follow the basis: W32 full took 103 CPU seconds with its build
$(foreach build,$(FULL_BUILDS),$(eval $(call KLSS_CASE_RULE,$(build),test_klss_record_wide,2400)))
# the full-size builds simulate at 40 to 85 cycles per second
$(foreach build,$(FULL_BUILDS),$(eval $(call KLSS_CASE_RULE,$(build),test_klss_target,14400)))

.PHONY: $(KLSS_TESTS) $(KLSS_FULL_RUNS) test-klss-w64_layout test-klss-w32_layout perf-klss-w64

test-klss-w64_layout: $(addprefix test-klss-w64_layout-,$(KLSS_LAYOUT))
	@true

test-klss-w32_layout: $(addprefix test-klss-w32_layout-,$(KLSS_LAYOUT) $(KLSS_W32))
	@true

perf-klss-w64:
	-@$(MAKE) --no-print-directory -k test-klss-w64-test_klss_target
	@grep -h "cycles from start to retirement" build/logs/klss_w64_test_klss_target.log || \
	  { echo "perf-klss-w64: no figure in the log"; exit 1; }
	@! grep -l "FAILED\|known failure" build/logs/klss_w64_test_klss_target.log

# the checks, both domains and the read errors. CPU seconds of each run with its build, from the
# .ci/run of 2f1429d: w64_layout 75 + 59 + 105, w32_layout 50, 289 in all. The reuse of constant slots
# by group blocks, the conversion behind busy lanes and the cut digit (132, 297 and 179 s there) run in
# make test-full, and the command unit bench of CI checks their waits for every shape.
KLSS_CI := $(addprefix test-klss-w64_layout-,test_klss_checks test_klss_c2_eval test_klss_read_errors) \
           $(addprefix test-klss-w32_layout-,test_klss_c3_coef)

CI_TESTS       += $(KLSS_CI)
EXTENDED_TESTS += $(filter-out $(KLSS_CI),$(KLSS_TESTS)) $(KLSS_FULL_RUNS)
