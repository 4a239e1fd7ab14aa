# =============================================================================
# tests_scale.mk : basis conversion and scaling test targets
# =============================================================================

SCALE_BUILDS := w64_layout w32_layout w64
SCALE_TESTS  := $(addprefix test-scale-,$(SCALE_BUILDS))

.PHONY: test-scale test-scale-macros $(SCALE_TESTS)

# -----------------------------------------------------------------------------
# Conversion front end and constant stores
# -----------------------------------------------------------------------------

test-scale: $(SCALE_TESTS)
	@true

# the same runs with the RAM wrappers mapped to the macro models
test-scale-macros:
	@RP_STEP_TAG=macros $(MAKE) --no-print-directory test-scale BUILD_DIR=$(BUILD_DIR)/macros \
	  UNIT_ARGS="$(UNIT_ARGS) $(MACRO_ARGS)"

$(SCALE_TESTS): test-scale-%:
	@$(STEP) test_scale_$* $(SIM_RUN) --top tb_scale --module test_scale -f $(RTL_DIR)/rp_scale.f \
	  --param CFG_SEL=$(CFG_SEL_$*) --source dv/unit/scale/tb_scale.sv --pythonpath dv/unit/scale \
	  --build $(BUILD_DIR)/scale_$* $(UNIT_ARGS)

# -----------------------------------------------------------------------------
# Lint of rp_scale before it is part of rp_top
# -----------------------------------------------------------------------------

SCALE_LINTS := $(addprefix lint-scale-,w64_layout w32_layout)

.PHONY: lint-scale $(SCALE_LINTS)

lint-scale: $(SCALE_LINTS)
	@true

$(SCALE_LINTS): lint-scale-%:
	@$(STEP) lint_scale_$* verilator --lint-only -Wall -Irtl rtl/lint.vlt -F rtl/rp_scale.f \
	  dv/unit/scale/lint_scale.sv --top-module lint_scale -GCFG_SEL=$(CFG_SEL_$*)

# -----------------------------------------------------------------------------
# Synthesis of rp_scale through its wrapper (outside CI)
# -----------------------------------------------------------------------------

synth-scale-%:
	$(SYNTH_RUN) rp_scale_syn build/synth/scale_$* -F $(RTL_F) -F $(SYN_F) -G CFG_SEL=$(CFG_SEL_$*)
