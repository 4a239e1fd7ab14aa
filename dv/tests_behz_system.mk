# =============================================================================
# tests_behz_system.mk : BFV, mixing and error cases of the int forms
# =============================================================================

BEHZ_BFV_CASES := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_behz_bfv.py)
BEHZ_ERR_CASES := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_behz_errors.py)
BEHZ_BFV_TESTS := $(foreach build,$(TOP_BUILDS),$(addprefix test-behz-bfv-$(build)-,$(BEHZ_BFV_CASES)))
BEHZ_ERR_TESTS := $(foreach build,$(TOP_BUILDS),$(addprefix test-behz-err-$(build)-,$(BEHZ_ERR_CASES)))

# testbench file list; the mutant target points it at a copy
BEHZ_TB_F ?= dv/tb/rp_tb.f
BEHZ_OUT  ?=

.PHONY: $(BEHZ_BFV_TESTS) $(BEHZ_ERR_TESTS) test-behz-bfv-mutant

# build, case, module, name
define BEHZ_SYSTEM_RULE
test-behz-$(4)-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_BFV_OUT=$$(BEHZ_OUT) $$(STEP) behz_$(4)_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top \
	  --module $(3) --testcase $(2) -f $$(BEHZ_TB_F) --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/behz_$(4)_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(BEHZ_BFV_CASES),\
  $(eval $(call BEHZ_SYSTEM_RULE,$(build),$(case),test_behz_bfv,bfv))))
$(foreach build,$(TOP_BUILDS),$(foreach case,$(BEHZ_ERR_CASES),\
  $(eval $(call BEHZ_SYSTEM_RULE,$(build),$(case),test_behz_errors,err))))

test-behz-bfv-%: $(addprefix test-behz-bfv-%-,$(BEHZ_BFV_CASES))
	@true

test-behz-err-%: $(addprefix test-behz-err-%-,$(BEHZ_ERR_CASES))
	@true

# -----------------------------------------------------------------------------
# Test bug: the lift's r not centred
# -----------------------------------------------------------------------------
# A copy of rtl/ and dv/tb/ with the one line of dv/mutants/behz_lift_uncentred.txt changed runs one
# squaring on both paths. The target passes only when the noise check of the chain fails on the copy,
# and it reports the exactness check beside it. The copy is never part of the product.

BEHZ_MUTANT_DIR  = $(BUILD_DIR)/behz_mutant
BEHZ_MUTANT_SPEC := dv/mutants/behz_lift_uncentred.txt
BEHZ_MUTANT_FILE  = $(shell sed -n 's/^file=//p' $(BEHZ_MUTANT_SPEC))
BEHZ_MUTANT_SED   = $(shell sed -n 's/^sed=//p' $(BEHZ_MUTANT_SPEC))

test-behz-bfv-mutant:
	@test -n "$(BEHZ_MUTANT_FILE)" -a -n '$(BEHZ_MUTANT_SED)' || \
	  { echo "$(BEHZ_MUTANT_SPEC): the file or the sed expression of the test bug is not filled in"; exit 1; }
	@rm -rf $(BEHZ_MUTANT_DIR) && mkdir -p $(BEHZ_MUTANT_DIR)/dv && cp -r $(RTL_DIR) $(BEHZ_MUTANT_DIR)/rtl \
	  && cp -r dv/tb $(BEHZ_MUTANT_DIR)/dv/tb
	@sed -i '$(BEHZ_MUTANT_SED)' $(BEHZ_MUTANT_DIR)/rtl/$(BEHZ_MUTANT_FILE)
	@test "$$(diff $(RTL_DIR)/$(BEHZ_MUTANT_FILE) $(BEHZ_MUTANT_DIR)/rtl/$(BEHZ_MUTANT_FILE) | grep -c '^>')" = 1 || \
	  { echo "the test bug does not change exactly one line of $(BEHZ_MUTANT_FILE)"; exit 1; }
	-@RP_BFV_DEPTH=1 RP_STEP_TAG=mutant $(MAKE) --no-print-directory test-behz-bfv-w64_layout-test_bfv_chain \
	  BEHZ_TB_F=$(BEHZ_MUTANT_DIR)/dv/tb/rp_tb.f BUILD_DIR=$(BEHZ_MUTANT_DIR)/build \
	  BEHZ_OUT=$(abspath $(BEHZ_MUTANT_DIR))/chain.json
	@$(PY) -c 'import json, sys; r = json.load(open(sys.argv[1])); \
	  print("test bug: noise check", "passed" if r["noise"] else "failed", "| exactness check", \
	  "passed" if r["exact"] else "failed", "| decryption", "passed" if r["decrypts"] else "failed"); \
	  [print(" ", line) for line in r["lines"]]; sys.exit(0 if not r["noise"] else 1)' \
	  $(BEHZ_MUTANT_DIR)/chain.json

# -----------------------------------------------------------------------------
# CI and extended sets
# -----------------------------------------------------------------------------
# W64 layout runs every case in CI but the chain, which takes about nine CPU-minutes; the chain, W32
# layout, the chain's test bug and the rest run in make test-full.

BEHZ_CI := $(addprefix test-behz-bfv-w64_layout-,$(filter-out test_bfv_chain,$(BEHZ_BFV_CASES))) \
           $(addprefix test-behz-err-w64_layout-,$(BEHZ_ERR_CASES))

CI_TESTS       += $(BEHZ_CI)
EXTENDED_TESTS += $(filter-out $(BEHZ_CI),$(BEHZ_BFV_TESTS) $(BEHZ_ERR_TESTS)) test-behz-bfv-mutant
