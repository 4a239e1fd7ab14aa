# =============================================================================
# tests.mk : unit and top-level test targets
# =============================================================================
# RTL_DIR and BUILD_DIR let the mutant runner point a test at a mutated copy.

RTL_DIR   ?= rtl
BUILD_DIR ?= build/test
SEED      ?= 1
UNIT_ARGS  = --seed $(SEED) --known $(KNOWN)

UNIT_TESTS := test-lane test-ew test-ntt test-spad test-ram-map test-dma test-fifo test-cmd test-csr
TOP_TESTS  = $(foreach build,$(TOP_BUILDS),$(addprefix test-top-$(build)-,$(TOP_CASES))) \
             test-top-w64-test_registers test-top-w32-test_registers test-busy-w64-12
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
	  --source dv/unit/ew/tb_ew.sv --pythonpath dv/unit/ew --pythonpath dv/unit/lane --pythonpath dv/model \
	  --build $(BUILD_DIR)/ew $(UNIT_ARGS)

test-ntt:
	@$(STEP) test_ntt $(SIM_RUN) --top tb_ntt --module test_ntt -f $(RTL_DIR)/rp_lane.f \
	  -f $(RTL_DIR)/rp_ntt.f --source dv/unit/ntt/tb_lane_model.sv --source dv/unit/ntt/tb_ntt.sv \
	  --pythonpath dv/unit/ntt --pythonpath dv/model \
	  --build $(BUILD_DIR)/ntt $(UNIT_ARGS)

test-spad:
	@$(STEP) test_spad $(SIM_RUN) --top tb_spad --module test_spad -f $(RTL_DIR)/rp_spad.f \
	  --source dv/unit/spad/tb_spad.sv --pythonpath dv/unit/spad --pythonpath dv/model \
	  --build $(BUILD_DIR)/spad $(UNIT_ARGS)

test-dma:
	@$(STEP) test_dma $(SIM_RUN) --top tb_dma --module test_dma -f $(RTL_DIR)/rp_dma.f \
	  -f dv/tb/rp_tb_axi.f --source dv/unit/dma/tb_dma.sv --pythonpath dv/unit/dma --pythonpath dv/model \
	  --build $(BUILD_DIR)/dma $(UNIT_ARGS)

test-ram-map:
	@$(STEP) test_ram_map $(SIM_RUN) --top tb_ram_map --module test_ram_map -f $(RTL_DIR)/rp_spad.f \
	  --source $(RTL_DIR)/rp_ram_1r1w.sv --source dv/unit/spad/tb_ram_map.sv --pythonpath dv/unit/spad \
	  --build $(BUILD_DIR)/ram_map $(UNIT_ARGS)

test-fifo:
	@$(STEP) test_fifo $(SIM_RUN) --top tb_fifo --module test_fifo -f $(RTL_DIR)/rp_dma.f \
	  --source dv/unit/dma/tb_fifo.sv --pythonpath dv/unit/dma --build $(BUILD_DIR)/fifo $(UNIT_ARGS)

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
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_BUSY_LOG_N=$$(BUSY_LOG_N) $$(STEP) top_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top --module test_top \
	  --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/top_$(1)_$(2) $$(UNIT_ARGS)
endef

# Full-size builds simulate at under a hundred cycles per second, so CI runs the register test on both
# and the busy-slot target at N = 2^12 on W64; make perf runs the full measurements outside CI.
FULL_CASES  := test_registers test_load_store_roundtrip test_arithmetic test_busy_slots test_dma_rate
FULL_BUILDS := w64 w32
BUSY_LOG_N  ?=

$(foreach build,$(TOP_BUILDS),$(foreach case,$(TOP_CASES),$(eval $(call TOP_CASE_RULE,$(build),$(case)))))
$(foreach build,$(FULL_BUILDS),$(foreach case,$(FULL_CASES),$(eval $(call TOP_CASE_RULE,$(build),$(case)))))

test-top-%: $(addprefix test-top-%-,$(TOP_CASES))
	@true

test: $(MODEL_TESTS) $(UNIT_TESTS) $(TOP_TESTS)

test-busy-w64-12:
	@$(MAKE) --no-print-directory test-top-w64-test_busy_slots BUSY_LOG_N=12

# -----------------------------------------------------------------------------
# Full-size measurements, outside CI
# -----------------------------------------------------------------------------

.PHONY: perf
perf:
	$(MAKE) -k test-top-w64-test_busy_slots BUSY_LOG_N=10,12,14,16
	$(MAKE) -k test-top-w32-test_busy_slots BUSY_LOG_N=10,12,14,16
	$(MAKE) -k test-top-w64-test_dma_rate test-top-w32-test_dma_rate
	$(MAKE) -k perf-ntt-0 perf-ntt-1

# transform throughput at full size with the behavioural lane model of the unit testbench
perf-ntt-%:
	RP_NTT_BIG=1 $(SIM_RUN) --top tb_ntt --module test_ntt --testcase test_throughput \
	  -f $(RTL_DIR)/rp_lane.f -f $(RTL_DIR)/rp_ntt.f --source dv/unit/ntt/tb_lane_model.sv \
	  --source dv/unit/ntt/tb_ntt.sv --pythonpath dv/unit/ntt --param CFG_SEL=$* --param LANE_MODEL=1 \
	  --build $(BUILD_DIR)/perf_ntt_$*
