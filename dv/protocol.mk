# =============================================================================
# protocol.mk : model checks of the tile link protocol
# =============================================================================
# Every Murphi model in dv/protocol is a target model-<model>, and make model
# runs them all, one after the other. They are not part of CI. A run fails when
# rumur or gcc is missing, when a model reports an error, a deadlock or a cover
# point it never reaches, when its output lacks the state count, and when it
# runs past MODEL_LIMIT seconds.
#
# A case target model-<case> checks a copy of a model with one constant
# changed to the reading of the text that the case found wrong. It passes only
# when the checker reports the error of the case.

MODEL_DIR   ?= build/model
MODEL_LIMIT := 300
MODEL_NAMES := $(basename $(notdir $(wildcard dv/protocol/*.m)))
MODEL_RUNS  := $(addprefix model-,$(MODEL_NAMES))

# case: model, constant, value of the text, expected error
MODEL_CASES        := ce9 ce10
MODEL_CASE_ce9     := rp_link_messages TABLE true
MODEL_EXPECT_ce9   := DATA sent on the READY of another command
MODEL_CASE_ce10    := rp_link_receive AHEAD true
MODEL_EXPECT_ce10  := DATA counted before an earlier packet of its exchange

# one thread, so that a run takes one core
MODEL_GEN   := rumur --threads 1 --deadlock-detection stuck --colour off
MODEL_CC    := gcc -std=c11 -O2 -mcx16

.PHONY: model $(MODEL_RUNS) $(addprefix model-,$(MODEL_CASES))

model: $(MODEL_RUNS) $(addprefix model-,$(MODEL_CASES))

# Build and run the checker of $(1).m in $(MODEL_DIR), leaving its exit status
# in status and its run time in secs.
define MODEL_CHECK
	command -v rumur > /dev/null || fail "rumur is not installed (apt package rumur)"; \
	command -v gcc > /dev/null || fail "gcc is not installed"; \
	$(MODEL_GEN) --output $(MODEL_DIR)/$(1).c $(2) > $(MODEL_DIR)/$(1).log 2>&1 || \
	  { tail -5 $(MODEL_DIR)/$(1).log; fail "rumur could not translate $(2), see $(MODEL_DIR)/$(1).log"; }; \
	$(MODEL_CC) -o $(MODEL_DIR)/$(1) $(MODEL_DIR)/$(1).c -lpthread >> $(MODEL_DIR)/$(1).log 2>&1 || \
	  { tail -5 $(MODEL_DIR)/$(1).log; fail "gcc could not build the checker, see $(MODEL_DIR)/$(1).log"; }; \
	start=$$$$(date +%s); \
	timeout --kill-after=10 $(MODEL_LIMIT) $(MODEL_DIR)/$(1) > $(MODEL_DIR)/$(1).out 2>&1; \
	status=$$$$?; secs=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$status -eq 124 ] || [ $$$$status -eq 137 ]; then fail "ran past $(MODEL_LIMIT) s"; fi; \
	count=$$$$(sed -n 's/^[[:space:]]*\([0-9]\+\) states, \([0-9]\+\) rules fired.*/\1 states, \2 rules fired/p' \
	  $(MODEL_DIR)/$(1).out | tail -1)
endef

# The quiescent end state of a model has a rule that changes nothing, so
# deadlock detection looks for states without any enabled rule.
define MODEL_RUN
model-$(1):
	@mkdir -p $(MODEL_DIR); \
	fail() { echo "FAIL model-$(1): $$$$1"; exit 1; }; \
	$(call MODEL_CHECK,$(1),dv/protocol/$(1).m); \
	sed -n -e '/error trace for the error/{n;n;p;}' -e '/cover .* not hit/p' $(MODEL_DIR)/$(1).out | head -5; \
	[ $$$$status -eq 0 ] || fail "the checker found an error (exit $$$$status), trace in $(MODEL_DIR)/$(1).out"; \
	grep -q 'No error found' $(MODEL_DIR)/$(1).out || fail "no verdict in $(MODEL_DIR)/$(1).out"; \
	[ -n "$$$$count" ] || fail "no state count in $(MODEL_DIR)/$(1).out"; \
	echo "PASS model-$(1): $$$$count, $$$$secs s"
endef

define MODEL_CASE
model-$(1):
	@mkdir -p $(MODEL_DIR); \
	fail() { echo "FAIL model-$(1): $$$$1"; exit 1; }; \
	set -- $(MODEL_CASE_$(1)); \
	sed "s/^\( *$$$$2 *: *\)[a-z0-9]*;/\1$$$$3;/" dv/protocol/$$$$1.m > $(MODEL_DIR)/$(1).m; \
	grep -q "^ *$$$$2 *: *$$$$3;" $(MODEL_DIR)/$(1).m || fail "constant $$$$2 not found in dv/protocol/$$$$1.m"; \
	$(call MODEL_CHECK,$(1),$(MODEL_DIR)/$(1).m); \
	[ $$$$status -ne 0 ] || fail "the checker found no error, $(MODEL_DIR)/$(1).out"; \
	found=$$$$(sed -n '/error trace for the error/{n;n;s/^[[:space:]]*//;p;}' $(MODEL_DIR)/$(1).out | head -1); \
	case "$$$$found" in \
	  *"$(MODEL_EXPECT_$(1))"*) ;; \
	  *) fail "expected '$(MODEL_EXPECT_$(1))', the checker gave '$$$$found'";; \
	esac; \
	echo "PASS model-$(1): $$$$found, $$$$count, $$$$secs s"
endef

$(foreach m,$(MODEL_NAMES),$(eval $(call MODEL_RUN,$(m))))
$(foreach c,$(MODEL_CASES),$(eval $(call MODEL_CASE,$(c))))
