# =============================================================================
# tests_queues.mk : full queues, port stalls and held credits
# =============================================================================
# One simulation per case and layout build, test-queue-<build>-<case>. CI runs
# every case on W32 layout, which the coverage share takes under Verilator; the
# W64 layout runs are in the extended set.

QUEUE_CASES := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_queues.py)
QUEUE_TESTS := $(foreach build,$(TOP_BUILDS),$(addprefix test-queue-$(build)-,$(QUEUE_CASES)))

define QUEUE_CASE_RULE
test-queue-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) queue_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top --module test_queues \
	  --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/queue_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(QUEUE_CASES),$(eval $(call QUEUE_CASE_RULE,$(build),$(case)))))

.PHONY: $(QUEUE_TESTS)

test-queue-%: $(addprefix test-queue-%-,$(QUEUE_CASES))
	@true

QUEUE_CI := $(addprefix test-queue-w32_layout-,$(QUEUE_CASES))

CI_TESTS       += $(QUEUE_CI)
EXTENDED_TESTS += $(filter-out $(QUEUE_CI),$(QUEUE_TESTS))
