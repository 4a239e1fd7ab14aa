# =============================================================================
# tests_hoist.mk : hoisted-rotation test targets
# =============================================================================
# One simulation per case and build, test-hoist-<build>-<case>. Four rotations
# in flight and d = 5 need the 64 limbs that W32 layout holds at N = 2^10, so
# those cases run on W32 layout alone. N = 2^16 and the target shape need the
# full-size builds. perf-hoist-w64 holds the target run. CI runs one build of
# 15 cases, about 10 CPU-minutes as measured with their builds included, and
# make test-full runs the rest.

HOIST_CASES  := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_hoist.py)
HOIST_FULL   := test_hoist_target test_hoist_n16_region
HOIST_W32    := test_hoist_digits_above_group test_hoist_in_flight test_hoist_rows_in_flight \
                test_hoist_key_error
HOIST_LAYOUT := $(filter-out $(HOIST_FULL) $(HOIST_W32),$(HOIST_CASES))
HOIST_TESTS  := $(foreach build,$(TOP_BUILDS),$(addprefix test-hoist-$(build)-,$(HOIST_LAYOUT))) \
                $(addprefix test-hoist-w32_layout-,$(HOIST_W32))
HOIST_FULL_RUNS := $(foreach build,$(FULL_BUILDS),$(addprefix test-hoist-$(build)-,$(HOIST_FULL)))

# build, case, step limit in seconds
define HOIST_CASE_RULE
test-hoist-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_STEP_LIMIT=$(3) $$(STEP) hoist_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top \
	  --module test_hoist --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) \
	  --pythonpath dv/tests --pythonpath dv/model --build $$(BUILD_DIR)/hoist_$(1)_$(2) --tag $(1) \
	  $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(HOIST_LAYOUT),$(eval $(call HOIST_CASE_RULE,$(build),$(case),2400))))
$(foreach case,$(HOIST_W32),$(eval $(call HOIST_CASE_RULE,w32_layout,$(case),2400)))
# the full-size builds simulate at 40 to 85 cycles per second, and the run holds about 170,000 cycles
$(foreach build,$(FULL_BUILDS),$(eval $(call HOIST_CASE_RULE,$(build),test_hoist_target,21600)))
$(foreach build,$(FULL_BUILDS),$(eval $(call HOIST_CASE_RULE,$(build),test_hoist_n16_region,7200)))

.PHONY: $(HOIST_TESTS) $(HOIST_FULL_RUNS) test-hoist-w64_layout test-hoist-w32_layout perf-hoist-w64

test-hoist-w64_layout: $(addprefix test-hoist-w64_layout-,$(HOIST_LAYOUT))
	@true

test-hoist-w32_layout: $(addprefix test-hoist-w32_layout-,$(HOIST_LAYOUT) $(HOIST_W32))
	@true

perf-hoist-w64:
	-@$(MAKE) --no-print-directory -k test-hoist-w64-test_hoist_target
	@grep -h "cycles from the hoist's start\|one hrot alone\|four auto" build/logs/hoist_w64_test_hoist_target.log || \
	  { echo "perf-hoist-w64: no figure in the log"; exit 1; }
	@! grep -l "FAILED\|known failure" build/logs/hoist_w64_test_hoist_target.log

# CPU seconds of each run in one measurement, build included: w64_layout 32 + 72 + 29 + 35 + 40 + 35 + 35 + 24,
# w32_layout 33 + 47 + 73 + 21 + 24 + 44 + 56, 600 in all
HOIST_CI := $(addprefix test-hoist-w64_layout-,test_hoist_checks test_hoist_c2_eval test_hoist_failed \
              test_hoist_groups test_hoist_ecc_raised test_hoist_reset_mid_hrot test_hoist_halt test_hoist_region) \
            $(addprefix test-hoist-w32_layout-,test_hoist_check_shapes test_hoist_n_change test_hoist_c3_coef \
              test_hoist_key_error test_hoist_in_flight test_hoist_every_level_dnum2 \
              test_hoist_digits_above_group test_hoist_ecc_source)

CI_TESTS       += $(HOIST_CI)
EXTENDED_TESTS += $(filter-out $(HOIST_CI),$(HOIST_TESTS)) $(HOIST_FULL_RUNS)

# The mutant rows of the hoist and hrot programs run these cases in one simulation, so one
# row reaches the checks, both domains, k = 1 and k > 1, several groups and the ring. The
# design comes from RTL_DIR, so a mutant's copy of the RTL is the one simulated.
HOIST_SET := test_hoist_checks test_hoist_c2_eval test_hoist_c1_coef test_hoist_c3_eval test_hoist_in_flight \
             test_hoist_every_level_dnum2 test_hoist_groups

HOIST_SET_RE := $(shell echo $(HOIST_SET) | tr ' ' '|')

.PHONY: test-hoist-set-w32_layout

test-hoist-set-w32_layout:
	@RP_CFG_SEL=$(CFG_SEL_w32_layout) $(STEP) hoist_set_w32_layout $(SIM_RUN) --top rp_tb_top --module test_hoist \
	  --testcase '\.($(HOIST_SET_RE))$$' -f $(RTL_DIR)/rp_top.f -f dv/tb/rp_tb_axi.f --source dv/tb/rp_tb_top.sv \
	  --param CFG_SEL=$(CFG_SEL_w32_layout) --pythonpath dv/tests --pythonpath dv/model \
	  --build $(BUILD_DIR)/hoist_set_w32_layout --tag w32_layout $(UNIT_ARGS)

EXTENDED_TESTS += test-hoist-set-w32_layout
