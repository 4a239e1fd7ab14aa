# =============================================================================
# tests.mk : unit and top-level test targets
# =============================================================================
# RTL_DIR and BUILD_DIR let the mutant runner point a test at a mutated copy.

RTL_DIR   ?= rtl
BUILD_DIR ?= build/test
SEED      ?= 1
UNIT_ARGS  = --seed $(SEED) --known $(KNOWN)

UNIT_TESTS := test-lane test-ew test-ntt test-spad test-dma test-cmd test-csr
TOP_TESTS  = $(foreach build,$(TOP_BUILDS),$(addprefix test-top-$(build)-,$(TOP_CASES))) \
             $(foreach build,$(FULL_BUILDS),$(addprefix test-top-$(build)-,$(FULL_CASES)))
MODEL_TESTS := test-model

.PHONY: test $(UNIT_TESTS) $(TOP_TESTS) $(MODEL_TESTS)

# -----------------------------------------------------------------------------
# Reference model, without a simulator
# -----------------------------------------------------------------------------

test-model:
	@$(STEP) test_model $(PY) dv/scripts/pytest_count.py dv/model

# -----------------------------------------------------------------------------
# Unit testbenches
# -----------------------------------------------------------------------------

test-lane:
	@$(STEP) test_lane $(SIM_RUN) --top tb_lane --module test_lane -f $(RTL_DIR)/rp_lane.f \
	  --source dv/unit/lane/tb_lane.sv --pythonpath dv/unit/lane --pythonpath dv/model \
	  --build $(BUILD_DIR)/lane $(UNIT_ARGS)

test-ew:
	@$(STEP) test_ew $(SIM_RUN) --top tb_ew --module test_ew -f $(RTL_DIR)/rp_lane.f \
	  --source dv/unit/ew/tb_ew.sv --pythonpath dv/unit/ew --pythonpath dv/model \
	  --build $(BUILD_DIR)/ew $(UNIT_ARGS)

test-ntt:
	@$(STEP) test_ntt $(SIM_RUN) --top tb_ntt --module test_ntt -f $(RTL_DIR)/rp_ntt_tb.f \
	  --source dv/unit/ntt/tb_ntt.sv --pythonpath dv/unit/ntt --pythonpath dv/model \
	  --build $(BUILD_DIR)/ntt $(UNIT_ARGS)

test-spad:
	@$(STEP) test_spad $(SIM_RUN) --top tb_spad --module test_spad -f $(RTL_DIR)/rp_spad.f \
	  --source dv/unit/spad/tb_spad.sv --pythonpath dv/unit/spad --pythonpath dv/model \
	  --build $(BUILD_DIR)/spad $(UNIT_ARGS)

test-dma:
	@$(STEP) test_dma $(SIM_RUN) --top tb_dma --module test_dma -f $(RTL_DIR)/rp_dma.f \
	  --source dv/unit/dma/tb_dma.sv --pythonpath dv/unit/dma --pythonpath dv/model \
	  --build $(BUILD_DIR)/dma $(UNIT_ARGS)

test-cmd:
	@$(STEP) test_cmd $(SIM_RUN) --top tb_cmd --module test_cmd -f $(RTL_DIR)/rp_cmd.f \
	  --source dv/unit/cmd/tb_cmd.sv --pythonpath dv/unit/cmd --pythonpath dv/model \
	  --build $(BUILD_DIR)/cmd $(UNIT_ARGS)

test-csr:
	@$(STEP) test_csr $(SIM_RUN) --top tb_csr --module test_csr,test_regs_header -f $(RTL_DIR)/rp_csr.f \
	  --source dv/unit/csr/tb_csr.sv --pythonpath dv/unit/csr --pythonpath dv/model \
	  --build $(BUILD_DIR)/csr $(UNIT_ARGS)

# -----------------------------------------------------------------------------
# Top level
# -----------------------------------------------------------------------------

# Each top-level test runs as its own simulation, so make -j spreads them over the cores.
TOP_CASES  := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_top.py)
TOP_BUILDS := w64_layout w32_layout

define TOP_CASE_RULE
test-top-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) top_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top --module test_top \
	  --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/top_$(1)_$(2) $$(UNIT_ARGS)
endef

# full-size builds: the targets that need 64 and 128 lanes
FULL_CASES := test_registers test_load_store_roundtrip test_arithmetic test_busy_slots test_dma_rate
FULL_BUILDS := w64 w32

$(foreach build,$(TOP_BUILDS),$(foreach case,$(TOP_CASES),$(eval $(call TOP_CASE_RULE,$(build),$(case)))))
$(foreach build,$(FULL_BUILDS),$(foreach case,$(FULL_CASES),$(eval $(call TOP_CASE_RULE,$(build),$(case)))))

test-top-%: $(addprefix test-top-%-,$(TOP_CASES))
	@true

test: $(MODEL_TESTS) $(UNIT_TESTS) $(TOP_TESTS)
