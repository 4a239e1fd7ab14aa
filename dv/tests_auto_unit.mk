# =============================================================================
# tests_auto_unit.mk : automorphism unit test targets
# =============================================================================

AUTO_CFGS  := w64_layout w32_layout w64 w32
AUTO_TESTS := $(addprefix test-auto-unit-,$(AUTO_CFGS))
AUTO_PERF  := $(addprefix perf-auto-,$(AUTO_CFGS))

.PHONY: test-auto-unit $(AUTO_TESTS) $(AUTO_PERF) test-auto-unit-w64-16 test-auto-unit-w32-16

test-auto-unit: $(AUTO_TESTS)
	@true

# RP_AUTO_LOG_N_TOP raises the largest N of a run above 2^12 on the full-size builds
$(AUTO_TESTS): test-auto-unit-%:
	@RP_AUTO_LOG_N_TOP=$(AUTO_LOG_N_TOP) $(STEP) test_auto_unit_$*$(AUTO_TAG) $(SIM_RUN) --top tb_auto \
	  --module test_auto -f $(RTL_DIR)/rp_auto.f --source dv/unit/auto/tb_auto.sv --param CFG_SEL=$(CFG_SEL_$*) \
	  --pythonpath dv/unit/auto --build $(BUILD_DIR)/auto_unit_$*$(AUTO_TAG) $(AUTO_ARGS) $(UNIT_ARGS)

AUTO_LOG_N_TOP ?= 12

# cycles per limb at every N of the build
$(AUTO_PERF): perf-auto-%:
	@$(MAKE) --no-print-directory test-auto-unit-$* AUTO_ARGS="--testcase test_cycles_per_limb" AUTO_TAG=_perf \
	  AUTO_LOG_N_TOP=16

# every test up to N = 2^16 on a full-size build
test-auto-unit-w64-16 test-auto-unit-w32-16: test-auto-unit-%-16:
	@$(MAKE) --no-print-directory test-auto-unit-$* AUTO_TAG=_16 AUTO_LOG_N_TOP=16

# -----------------------------------------------------------------------------
# RAM macro models
# -----------------------------------------------------------------------------

AUTO_MACRO_TESTS := test-auto-unit-w64_layout-macros test-auto-unit-w32_layout-macros

.PHONY: $(AUTO_MACRO_TESTS)

$(AUTO_MACRO_TESTS): %-macros:
	@$(MACRO_TAG) $(MAKE) --no-print-directory $* BUILD_DIR=$(BUILD_DIR)/macros \
	  UNIT_ARGS="$(UNIT_ARGS) $(MACRO_ARGS)"

# -----------------------------------------------------------------------------
# CI and extended sets
# -----------------------------------------------------------------------------
# A full-size run up to N = 2^16 takes about a minute and a half, so CI runs the W64 one instead of
# the run that stops at 2^12. Both layout builds run under coverage in CI, and the W32 full run and
# the macro-model runs are in make test-full.

CI_TESTS       += test-auto-unit-w64-16 test-auto-unit-w64_layout test-auto-unit-w32_layout
EXTENDED_TESTS += test-auto-unit-w32-16 $(AUTO_MACRO_TESTS) $(AUTO_PERF)
