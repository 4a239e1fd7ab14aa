# =============================================================================
# tests_scale.mk : basis conversion and scaling test targets
# =============================================================================

SCALE_BUILDS := w64_layout w32_layout w64
SCALE_TESTS  := $(addprefix test-scale-,$(SCALE_BUILDS))

.PHONY: test-scale $(SCALE_TESTS) test-lane-ctrl

# -----------------------------------------------------------------------------
# Conversion front end and constant stores
# -----------------------------------------------------------------------------

test-scale: $(SCALE_TESTS)
	@true

$(SCALE_TESTS): test-scale-%:
	@$(STEP) test_scale_$* $(SIM_RUN) --top tb_scale --module test_scale -f $(RTL_DIR)/rp_scale.f \
	  --param CFG_SEL=$(CFG_SEL_$*) --source dv/unit/scale/tb_scale.sv --pythonpath dv/unit/scale \
	  --build $(BUILD_DIR)/scale_$* $(UNIT_ARGS)
