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

# One core, from the testbench's own configuration, with its two samplers and a
# writer of two slots (PRNG_CORES=2 to 5 runs another count). The rate target
# is that of six cores, so these runs leave out the two rate tests.
PRNG_ONE_TESTS  := $(addprefix test-prng-one-,$(PRNG_CFGS))
PRNG_CORES      ?= 1
PRNG_FUNCTIONAL := test_shake_known_answers|test_streams|test_stalled_writes|test_credits|test_skip_and_abort

.PHONY: $(PRNG_ONE_TESTS)

$(PRNG_ONE_TESTS): test-prng-one-%:
	@$(STEP) test_prng_one_$* $(SIM_RUN) --top tb_prng --module test_prng -f $(RTL_DIR)/rp_prng.f \
	  --source dv/unit/prng/tb_prng.sv --param CFG_SEL=$(CFG_SEL_$*) --param CORES=$(PRNG_CORES) \
	  --pythonpath dv/unit/prng --build $(BUILD_DIR)/prng_cores$(PRNG_CORES)_$* --tag $* \
	  --testcase '\.($(PRNG_FUNCTIONAL))$$' $(UNIT_ARGS)

# accepted-byte rate at the worst primes of the full-size builds
perf-prng: perf-prng-w64 perf-prng-w32

perf-prng-w64 perf-prng-w32: perf-prng-%:
	@$(MAKE) --no-print-directory test-prng-$* PRNG_ARGS="--testcase test_rate_worst_primes"

# W32 layout runs every test in CI under coverage; the W64 layout run repeats them on the other
# layout build and is in make test-full with the full-size runs.
PRNG_ONE_CI := $(filter-out test-prng-one-w32_layout,$(PRNG_ONE_TESTS))

CI_TESTS       += test-prng-w32_layout $(PRNG_ONE_CI)
EXTENDED_TESTS += test-prng-w64_layout test-prng-w64 test-prng-w32 test-prng-one-w32_layout
