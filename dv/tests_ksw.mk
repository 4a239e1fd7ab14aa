# =============================================================================
# tests_ksw.mk : key-switching test targets
# =============================================================================
# One simulation per case and build, test-ksw-<build>-<case>. The layout builds run
# every case but the full-size ones; CI runs the decryption, check and error cases
# on W32 layout and every other case on W64 layout. The full-size runs are
# measurements outside CI: perf-ksw-w64 holds the ksw target, perf-ksw-w32 its W32
# figure, perf-ksw-layout the layout figures and test-ksw-n14 the N = 2^14 run.

KSW_CASES   := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_ksw.py)
KSW_FULL    := test_ksw_target_w24 test_ksw_target_w9 test_ksw_n14
KSW_LAYOUT  := $(filter-out $(KSW_FULL),$(KSW_CASES))
KSW_TESTS   := $(foreach build,$(TOP_BUILDS),$(addprefix test-ksw-$(build)-,$(KSW_LAYOUT))) \
               $(foreach build,$(FULL_BUILDS),$(addprefix test-ksw-$(build)-,$(KSW_FULL)))

define KSW_CASE_RULE
test-ksw-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) ksw_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top --module test_ksw \
	  --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/ksw_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(KSW_LAYOUT),$(eval $(call KSW_CASE_RULE,$(build),$(case)))))
$(foreach build,$(FULL_BUILDS),$(foreach case,$(KSW_FULL),$(eval $(call KSW_CASE_RULE,$(build),$(case)))))

.PHONY: $(KSW_TESTS) perf-ksw-w64 perf-ksw-w32 perf-ksw-layout test-ksw-n14

test-ksw-%: $(addprefix test-ksw-%-,$(KSW_LAYOUT))
	@true

# the full-size runs take 40 to 85 simulated cycles per second, so each gets a longer step limit
perf-ksw-w64 perf-ksw-w32: perf-ksw-%:
	-@RP_STEP_LIMIT=14400 $(MAKE) --no-print-directory -k test-ksw-$*-test_ksw_target_w24 \
	  test-ksw-$*-test_ksw_target_w9
	@grep -h "cycles from start to retirement" build/logs/ksw_$*_test_ksw_target_w*.log || \
	  { echo "perf-ksw-$*: no figure in the logs"; exit 1; }
	@! grep -l "FAILED\|known failure" build/logs/ksw_$*_test_ksw_target_w24.log

perf-ksw-layout: test-ksw-w64_layout-test_ksw_timed test-ksw-w32_layout-test_ksw_timed
	@grep -h "cycles from start to retirement" build/logs/ksw_w*_layout_test_ksw_timed.log

test-ksw-n14:
	@RP_STEP_LIMIT=14400 $(MAKE) --no-print-directory test-ksw-w64-test_ksw_n14

# -----------------------------------------------------------------------------
# CI and extended sets
# -----------------------------------------------------------------------------

KSW_W32_CI := test_ksw_c2_coef test_ksw_c3_eval test_ksw_every_level_dnum2 test_ksw_checks \
              test_ksw_key_error test_ksw_ecc_error test_ksw_ecc_error_after_stream
KSW_CI     := $(addprefix test-ksw-w64_layout-,$(filter-out $(KSW_W32_CI),$(KSW_LAYOUT))) \
              $(addprefix test-ksw-w32_layout-,$(KSW_W32_CI))

CI_TESTS       += $(KSW_CI)
EXTENDED_TESTS += $(filter-out $(KSW_CI),$(KSW_TESTS))
