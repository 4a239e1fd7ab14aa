# =============================================================================
# tests_prng.mk : key generator unit tests
# =============================================================================

PRNG_CFGS  := w64_layout w32_layout w64 w32
PRNG_TESTS := $(addprefix test-prng-,$(PRNG_CFGS))

.PHONY: test-prng perf-prng $(PRNG_TESTS)

test-prng: test-prng-w64_layout test-prng-w32_layout

$(PRNG_TESTS): test-prng-%:
	@$(STEP) test_prng_$* $(SIM_RUN) --top tb_prng --module test_prng -f $(RTL_DIR)/rp_prng.f \
	  --source dv/unit/prng/tb_prng.sv --param CFG_SEL=$(CFG_SEL_$*) --pythonpath dv/unit/prng \
	  --build $(BUILD_DIR)/prng_$* --tag $* $(PRNG_ARGS) $(UNIT_ARGS)

# accepted-byte rate at the worst primes of the full-size builds
perf-prng: perf-prng-w64 perf-prng-w32

perf-prng-w64 perf-prng-w32: perf-prng-%:
	@$(MAKE) --no-print-directory test-prng-$* PRNG_ARGS="--testcase test_rate_worst_primes"

CI_TESTS       += test-prng-w64_layout test-prng-w32_layout
EXTENDED_TESTS += test-prng-w64 test-prng-w32
