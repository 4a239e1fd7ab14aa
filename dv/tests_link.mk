# =============================================================================
# tests_link.mk : tile link unit test targets
# =============================================================================
# test-link-<build>-t<tiles> runs every case on a ring of that many link units.
# test-link runs the three row sizes (F = 2, 1 and 16) on a ring of three and
# the rings of two and four on W64 layout; each takes seconds.

LINK_BUILDS := w64_layout w32_layout w64
LINK_RINGS  := 2 3 4
LINK_TESTS  := $(foreach build,$(LINK_BUILDS),$(addprefix test-link-$(build)-t,$(LINK_RINGS)))

.PHONY: test-link test-link-all $(LINK_TESTS)

LINK_CI := test-link-w64_layout-t3 test-link-w32_layout-t3 test-link-w64-t3 test-link-w64_layout-t2 \
           test-link-w64_layout-t4

test-link: $(LINK_CI)
	@true

test-link-all: $(LINK_TESTS)
	@true

link_build = $(firstword $(subst -t, ,$(1)))
link_tiles = $(lastword $(subst -t, ,$(1)))

$(LINK_TESTS): test-link-%:
	@$(STEP) test_link_$(subst -,_,$*) $(SIM_RUN) --top tb_link --module test_link -f $(RTL_DIR)/rp_link.f \
	  --source dv/unit/link/tb_link.sv $(UNIT_BIND) --param CFG_SEL=$(CFG_SEL_$(call link_build,$*)) \
	  --param TILES=$(call link_tiles,$*) --pythonpath dv/unit/link --build $(BUILD_DIR)/link_$(subst -,_,$*) \
	  --tag $(call link_build,$*) --tag t$(call link_tiles,$*) $(UNIT_ARGS)

CI_TESTS       += $(LINK_CI)
EXTENDED_TESTS += $(filter-out $(LINK_CI),$(LINK_TESTS))

# Lint of the unit through its wrapper on every build, until rtl/rp_top.f lists it
LINK_LINTS := $(addprefix lint-link-verilator-,$(BUILDS)) $(addprefix lint-link-slang-,$(BUILDS))

.PHONY: lint-link $(LINK_LINTS)

lint-link: $(LINK_LINTS)

lint: lint-link

$(addprefix lint-link-verilator-,$(BUILDS)): lint-link-verilator-%:
	@$(STEP) lint_link_verilator_$* verilator --lint-only -Wall -Irtl rtl/lint.vlt -F $(RTL_DIR)/rp_link.f \
	  syn/wrappers/rp_link_syn.sv --top-module rp_link_syn -GCFG_SEL=$(CFG_SEL_$*)

$(addprefix lint-link-slang-,$(BUILDS)): lint-link-slang-%:
	@$(STEP) lint_link_slang_$* slang -Irtl -F $(RTL_DIR)/rp_link.f syn/wrappers/rp_link_syn.sv --top rp_link_syn \
	  -GCFG_SEL=$(CFG_SEL_$*)
