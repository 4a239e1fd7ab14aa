# =============================================================================
# tests_scale.mk : basis conversion and scaling test targets
# =============================================================================

# -----------------------------------------------------------------------------
# Basis conversion array, one simulation per configuration
# -----------------------------------------------------------------------------

BCONV_CFGS  := w64_layout w32_layout w64 w32
BCONV_TESTS := $(addprefix test-bconv-,$(BCONV_CFGS))

.PHONY: test-bconv perf-bconv-w64 perf-bconv-w32 $(BCONV_TESTS)

# CI runs the layout builds; the full-size builds give their cycles per pass through perf-bconv
test-bconv: test-bconv-w64_layout test-bconv-w32_layout

test: test-bconv

$(BCONV_TESTS): test-bconv-%:
	@$(STEP) test_bconv_$* $(SIM_RUN) --top tb_bconv --module test_bconv -f $(RTL_DIR)/rp_bconv.f \
	  --source dv/unit/bconv/tb_bconv.sv --param CFG_SEL=$(CFG_SEL_$*) --pythonpath dv/unit/bconv \
	  --pythonpath dv/model --build $(BUILD_DIR)/bconv_$* $(BCONV_ARGS) $(UNIT_ARGS)

perf-bconv-w64 perf-bconv-w32: perf-bconv-%:
	@$(MAKE) --no-print-directory test-bconv-$* BCONV_ARGS="--testcase test_cycles_per_pass"
