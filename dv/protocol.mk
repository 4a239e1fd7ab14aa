# =============================================================================
# protocol.mk : model checks of the tile link protocol
# =============================================================================
# Every Murphi model in dv/protocol is a target model-<model>, and make model
# runs them all. They are not part of CI. A run fails when rumur or gcc is
# missing, when a model reports an error, a deadlock or a cover point it never
# reaches, when its output lacks the state count, and when it runs past
# MODEL_LIMIT seconds.

MODEL_DIR   ?= build/model
MODEL_LIMIT := 300
MODEL_NAMES := $(basename $(notdir $(wildcard dv/protocol/*.m)))
MODEL_RUNS  := $(addprefix model-,$(MODEL_NAMES))

# one thread, so that a run takes one core
MODEL_GEN   := rumur --threads 1 --deadlock-detection stuck --colour off
MODEL_CC    := gcc -std=c11 -O2 -mcx16

.PHONY: model $(MODEL_RUNS)

model: $(MODEL_RUNS)

# The quiescent end state of a model has a rule that changes nothing, so
# deadlock detection looks for states without any enabled rule.
$(MODEL_RUNS): model-%:
	@mkdir -p $(MODEL_DIR); \
	log=$(MODEL_DIR)/$*.log; \
	fail() { echo "FAIL model-$*: $$1"; exit 1; }; \
	command -v rumur > /dev/null || fail "rumur is not installed (apt package rumur)"; \
	command -v gcc > /dev/null || fail "gcc is not installed"; \
	$(MODEL_GEN) --output $(MODEL_DIR)/$*.c dv/protocol/$*.m > $$log 2>&1 || \
	  { tail -5 $$log; fail "rumur could not translate dv/protocol/$*.m, see $$log"; }; \
	$(MODEL_CC) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread >> $$log 2>&1 || \
	  { tail -5 $$log; fail "gcc could not build the checker, see $$log"; }; \
	start=$$(date +%s); \
	timeout --kill-after=10 $(MODEL_LIMIT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.out 2>&1; \
	status=$$?; secs=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then fail "ran past $(MODEL_LIMIT) s"; fi; \
	sed -n -e '/error trace for the error/{n;n;p;}' -e '/cover .* not hit/p' $(MODEL_DIR)/$*.out | head -5; \
	[ $$status -eq 0 ] || fail "the checker found an error (exit $$status), trace in $(MODEL_DIR)/$*.out"; \
	grep -q 'No error found' $(MODEL_DIR)/$*.out || fail "no verdict in $(MODEL_DIR)/$*.out"; \
	count=$$(sed -n 's/^[[:space:]]*\([0-9]\+\) states, \([0-9]\+\) rules fired.*/\1 states, \2 rules fired/p' \
	  $(MODEL_DIR)/$*.out | tail -1); \
	[ -n "$$count" ] || fail "no state count in $(MODEL_DIR)/$*.out"; \
	echo "PASS model-$*: $$count, $$secs s"
