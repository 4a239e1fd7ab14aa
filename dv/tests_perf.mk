# =============================================================================
# tests_perf.mk : full-size transform and key-switching figures
# =============================================================================
# One simulation per case, test-perf-<build>-<case>, on the full-size builds and
# outside CI. They simulate at 40 to 85 cycles per second, so each step gets
# PERF_LIMIT seconds instead of the default limit.

PERF_CASES := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_perf.py)
PERF_TESTS := $(foreach build,$(FULL_BUILDS),$(addprefix test-perf-$(build)-,$(PERF_CASES)))
PERF_LIMIT ?= 7200

define PERF_CASE_RULE
test-perf-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_STEP_LIMIT=$$(PERF_LIMIT) $$(STEP) perf_$(1)_$(2) $$(SIM_RUN) \
	  --top rp_tb_top --module test_perf --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) \
	  --pythonpath dv/tests --pythonpath dv/model --build $$(BUILD_DIR)/perf_$(1)_$(2) --tag $(1) \
	  $$(UNIT_ARGS)
endef

$(foreach build,$(FULL_BUILDS),$(foreach case,$(PERF_CASES),$(eval $(call PERF_CASE_RULE,$(build),$(case)))))

.PHONY: $(PERF_TESTS) perf-ntt16-w64 perf-ksw-shapes

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

# N = 2^16 on W64 full, 2 limbs unless RP_PERF_LIMBS is set
perf-ntt16-w64: test-perf-w64-test_ntt_n16
	@grep -h "cycles per limb back to back" build/logs/perf_w64_test_ntt_n16.log || \
	  { echo "perf-ntt16-w64: no figure in the log"; exit 1; }

# design review rows KS1 (w = g') and KS2 (g < d), each against the ksw target
PERF_KSW_SHAPES := test_ksw_window_g test_ksw_group_1 test_ksw_group_2

perf-ksw-shapes:
	-@$(MAKE) --no-print-directory -k $(addprefix test-perf-w64-,$(PERF_KSW_SHAPES))
	@grep -h "cycles from start to retirement" $(patsubst %,build/logs/perf_w64_%.log,$(PERF_KSW_SHAPES)) || \
	  { echo "perf-ksw-shapes: no figure in the logs"; exit 1; }
	@! grep -l "FAILED\|known failure" $(patsubst %,build/logs/perf_w64_%.log,$(PERF_KSW_SHAPES))

EXTENDED_TESTS += $(PERF_TESTS)
