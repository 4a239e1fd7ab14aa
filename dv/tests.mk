# =============================================================================
# tests.mk : unit and top-level test targets
# =============================================================================
# RTL_DIR and BUILD_DIR let the mutant runner point a test at a mutated copy.
#
# Every test target belongs to one of two sets, which the Makefile declares
# before it includes the .mk files and reads after them:
#   CI_TESTS        make test, and so make ci: short, high-yield runs
#   EXTENDED_TESTS  make test-full only: further seeds, builds and long runs
# A .mk file appends its own targets after defining them, for example
#   CI_TESTS       += test-foo-w64_layout-test_bar_seed1
#   EXTENDED_TESTS += test-foo-w32_layout-test_bar_seed1 test-foo-w64_layout-test_bar_seed2
# A target made a prerequisite of test directly runs in CI and in make
# test-full. Longer targets should come first in a list, because make -j
# starts them in that order.

RTL_DIR   ?= rtl
BUILD_DIR ?= build/test
SEED      ?= 1
UNIT_ARGS  = --seed $(SEED) --known $(KNOWN)
# extra sources of the rp_dma and rp_cmd testbenches; a coverage run adds its bound cover points here
UNIT_BIND ?=

UNIT_TESTS := test-lane test-ew test-ntt test-spad test-ram-map test-dma test-fifo test-cmd test-csr
TOP_TESTS  = $(foreach build,$(TOP_BUILDS),$(addprefix test-top-$(build)-,$(TOP_CASES))) \
             test-top-w64-test_registers test-top-w32-test_registers test-busy-w64-12 \
             test-top-w64-test_dma_rate test-top-w64-test_dma_rate_offset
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

# the lane testbench under Verilator, for its simulation speed
test-vlane:
	@$(STEP) test_vlane $(VSIM_RUN) --top tb_lane --module test_lane -f $(RTL_DIR)/rp_lane.f \
	  --source dv/unit/lane/tb_lane.sv --pythonpath dv/unit/lane --pythonpath dv/model \
	  --build $(BUILD_DIR)/vlane --jobs 2 $(UNIT_ARGS)

.PHONY: test-vlane

test-ew:
	@$(STEP) test_ew $(SIM_RUN) --top tb_ew --module test_ew -f $(RTL_DIR)/rp_lane.f \
	  --source dv/unit/ew/tb_ew.sv --pythonpath dv/unit/ew --pythonpath dv/unit/lane --pythonpath dv/model \
	  --build $(BUILD_DIR)/ew $(UNIT_ARGS)

test-ntt:
	@$(STEP) test_ntt $(SIM_RUN) --top tb_ntt --module test_ntt -f $(RTL_DIR)/rp_lane.f \
	  -f $(RTL_DIR)/rp_ntt.f --source dv/unit/ntt/tb_lane_model.sv --source dv/unit/ntt/tb_ntt.sv \
	  --pythonpath dv/unit/ntt --pythonpath dv/model \
	  --build $(BUILD_DIR)/ntt $(UNIT_ARGS)

# CI runs the transform tests one per simulation, because together they take over half an hour
NTT_CASES := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/unit/ntt/test_ntt.py)
NTT_TESTS := $(addprefix test-ntt-,$(NTT_CASES))

.PHONY: $(NTT_TESTS)

$(NTT_TESTS): test-ntt-%:
	@$(STEP) test_ntt_$* $(SIM_RUN) --top tb_ntt --module test_ntt --testcase $* -f $(RTL_DIR)/rp_lane.f \
	  -f $(RTL_DIR)/rp_ntt.f --source dv/unit/ntt/tb_lane_model.sv --source dv/unit/ntt/tb_ntt.sv \
	  --pythonpath dv/unit/ntt --pythonpath dv/model \
	  --build $(BUILD_DIR)/ntt_$* $(UNIT_ARGS)

# Every transform case on each full-size build, one simulation per build. The cycle
# watchdogs are sized for the layout builds, and the longest full-size case takes 1.4 times them.
# With the lane array the two take 39 and 29 CPU-minutes, so they run in the extended set,
# with a step limit above the 2,539 s that W64 full took on a loaded machine.
NTT_FULL_TESTS := test-ntt-full-w64 test-ntt-full-w32

.PHONY: test-ntt-full $(NTT_FULL_TESTS)

test-ntt-full: $(NTT_FULL_TESTS)
	@true

$(NTT_FULL_TESTS): test-ntt-full-%:
	@RP_NTT_WATCHDOG_SCALE=2 RP_STEP_LIMIT=5400 $(STEP) test_ntt_full_$* $(SIM_RUN) --top tb_ntt --module test_ntt \
	  -f $(RTL_DIR)/rp_lane.f -f $(RTL_DIR)/rp_ntt.f --source dv/unit/ntt/tb_lane_model.sv \
	  --source dv/unit/ntt/tb_ntt.sv --param CFG_SEL=$(CFG_SEL_$*) --pythonpath dv/unit/ntt --pythonpath dv/model \
	  --build $(BUILD_DIR)/ntt_full_$* --tag $* $(UNIT_ARGS)

EXTENDED_TESTS += $(NTT_FULL_TESTS)

# The transform cases above run on W64 layout, the testbench's default; this runs them all on W32 layout.
.PHONY: test-ntt-w32_layout

test-ntt-w32_layout:
	@RP_STEP_LIMIT=5400 $(STEP) test_ntt_w32_layout $(SIM_RUN) --top tb_ntt --module test_ntt \
	  -f $(RTL_DIR)/rp_lane.f -f $(RTL_DIR)/rp_ntt.f --source dv/unit/ntt/tb_lane_model.sv \
	  --source dv/unit/ntt/tb_ntt.sv --param CFG_SEL=$(CFG_SEL_w32_layout) --pythonpath dv/unit/ntt \
	  --pythonpath dv/model --build $(BUILD_DIR)/ntt_w32_layout --tag w32_layout $(UNIT_ARGS)

EXTENDED_TESTS += test-ntt-w32_layout

test-spad:
	@$(STEP) test_spad $(SIM_RUN) --top tb_spad --module test_spad -f $(RTL_DIR)/rp_spad.f \
	  --source dv/unit/spad/tb_spad.sv --pythonpath dv/unit/spad --pythonpath dv/model \
	  --build $(BUILD_DIR)/spad $(UNIT_ARGS)

test-dma:
	@$(STEP) test_dma $(SIM_RUN) --top tb_dma --module test_dma -f $(RTL_DIR)/rp_dma.f \
	  -f dv/tb/rp_tb_axi.f --source dv/unit/dma/tb_dma.sv $(UNIT_BIND) --pythonpath dv/unit/dma --pythonpath dv/model \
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
	  --source dv/unit/cmd/tb_cmd.sv $(UNIT_BIND) --pythonpath dv/unit/cmd --pythonpath dv/model \
	  --build $(BUILD_DIR)/cmd $(UNIT_ARGS)

test-csr:
	@$(STEP) test_csr $(SIM_RUN) --top tb_csr --module test_csr,test_regs_header -f $(RTL_DIR)/rp_csr.f \
	  --source dv/unit/csr/tb_csr.sv --pythonpath dv/unit/csr --pythonpath dv/model \
	  --build $(BUILD_DIR)/csr $(UNIT_ARGS)

# the runner's rule for failed assertions, through both runner commands
.PHONY: test-sim-rule

test-sim-rule:
	@$(STEP) test_sim_rule $(PY) dv/unit/simrule/check_rule.py --build $(BUILD_DIR)/sim_rule \
	  --runner "sim=$(SIM_RUN) --seed $(SEED)" --runner "vsim=$(VSIM_RUN) --jobs 2 --seed $(SEED)"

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

# Full-size builds simulate at under a hundred cycles per second while the lanes work, so CI runs the
# register test on both, the busy-slot target at N = 2^12 on W64 and the DMA rate on W64, which keeps the
# lanes idle and takes about two minutes; make perf runs the full measurements outside CI.
FULL_CASES  := test_registers test_load_store_roundtrip test_arithmetic test_busy_slots test_dma_rate \
               test_dma_rate_offset
FULL_BUILDS := w64 w32
BUSY_LOG_N  ?=

$(foreach build,$(TOP_BUILDS),$(foreach case,$(TOP_CASES),$(eval $(call TOP_CASE_RULE,$(build),$(case)))))
$(foreach build,$(FULL_BUILDS),$(foreach case,$(FULL_CASES),$(eval $(call TOP_CASE_RULE,$(build),$(case)))))

test-top-%: $(addprefix test-top-%-,$(TOP_CASES))
	@true

# busy slots at one N per simulation, with a build and log of its own, so the sizes run in parallel
define BUSY_RULE
test-busy-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_BUSY_LOG_N=$(2) $$(STEP) busy_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top \
	  --module test_top --testcase test_busy_slots -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) \
	  --pythonpath dv/tests --pythonpath dv/model --build $$(BUILD_DIR)/busy_$(1)_$(2) $$(UNIT_ARGS)
endef

BUSY_TESTS := test-busy-w64-12 $(foreach build,$(TOP_BUILDS),$(addprefix test-busy-$(build)-,10 11 12))

.PHONY: $(BUSY_TESTS)

$(eval $(call BUSY_RULE,w64,12))
$(foreach build,$(TOP_BUILDS),$(foreach log_n,10 11 12,$(eval $(call BUSY_RULE,$(build),$(log_n)))))

# -----------------------------------------------------------------------------
# RAM macro models
# -----------------------------------------------------------------------------
# The units that hold RAMs, and two top-level cases per layout build, again with the wrappers
# mapped to macros and simulated on the macro models. Logs and builds get their own names.

MACRO_ARGS  := -f $(RTL_DIR)/sim/rp_macros.f --define RP_RAM_MACROS
# a coverage run of a macro-model target keeps its own tag (cov_macros)
MACRO_TAG    = RP_STEP_TAG=$${RP_STEP_TAG:+$${RP_STEP_TAG}_}macros
MACRO_UNITS := test-lane test-ew $(NTT_TESTS) test-spad test-ram-map test-dma test-fifo test-cmd test-csr
MACRO_CASES := test_arithmetic test_load_store_roundtrip
MACRO_TESTS := $(addsuffix -macros,$(MACRO_UNITS) \
               $(foreach build,$(TOP_BUILDS),$(addprefix test-top-$(build)-,$(MACRO_CASES))))

.PHONY: $(MACRO_TESTS)

$(MACRO_TESTS): %-macros:
	@$(MACRO_TAG) $(MAKE) --no-print-directory $* BUILD_DIR=$(BUILD_DIR)/macros \
	  UNIT_ARGS="$(UNIT_ARGS) $(MACRO_ARGS)"

# -----------------------------------------------------------------------------
# Top level under Verilator, one compiled model per build
# -----------------------------------------------------------------------------
# Every test of a build runs the model that vtop-model-BUILD compiles; Verilator
# skips the compile when no source changed. The full-size builds do not compile.

VTOP_BUILDS := w64_layout w32_layout
VTOP_JOBS   ?= 4
VTOP_TESTS   = $(foreach build,$(VTOP_BUILDS),$(addprefix test-vtop-$(build)-,$(TOP_CASES)))
# The four longest tests run under Verilator only through test-vtop-BUILD, not in make test: they take
# 10 to 15 minutes each there and also run on the simulator in make test.
VTOP_LONG    := test_busy_slots test_random_stream_seed1 test_random_stream_seed2_backpressure \
                test_random_stream_seed3_latency
VTOP_SHORT   = $(foreach build,$(VTOP_BUILDS),$(addprefix test-vtop-$(build)-,$(filter-out $(VTOP_LONG),$(TOP_CASES))))
VTOP_MODELS := $(addprefix vtop-model-,$(VTOP_BUILDS))

.PHONY: $(VTOP_MODELS) $(VTOP_TESTS)

define VTOP_MODEL_RULE
vtop-model-$(1):
	@$$(STEP) vtop_model_$(1) $$(VSIM_RUN) --build-only --top rp_tb_top --module test_top -f dv/tb/rp_tb.f \
	  --param CFG_SEL=$$(CFG_SEL_$(1)) --build $$(BUILD_DIR)/vtop_$(1)/model --jobs $$(VTOP_JOBS)
endef

# build, test, run name (vtop or vrand), extra options
define VTOP_CASE_RULE
test-$(3)-$(1)-$(2): vtop-model-$(1)
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) $(3)_$(1)_$(2) $$(VSIM_RUN) --prebuilt \
	  --model $$(BUILD_DIR)/vtop_$(1)/model --top rp_tb_top --module test_top --testcase $(2) \
	  --pythonpath dv/tests --pythonpath dv/model --build $$(BUILD_DIR)/$(3)_$(1)_$(2) --tag $(1) \
	  $(4) $$(UNIT_ARGS)
endef

$(foreach build,$(VTOP_BUILDS),$(eval $(call VTOP_MODEL_RULE,$(build))))
$(foreach build,$(VTOP_BUILDS),$(foreach case,$(TOP_CASES),\
  $(eval $(call VTOP_CASE_RULE,$(build),$(case),vtop))))

test-vtop-%: $(addprefix test-vtop-%-,$(TOP_CASES))
	@true

# -----------------------------------------------------------------------------
# Random start state
# -----------------------------------------------------------------------------
# Every flop and memory of rp_top starts from a random value: on the simulator by
# two seeds per test, under Verilator by one. Scratchpad rows are not cleared by
# reset, and every test writes a row before it reads it.

RAND_CASES  := test_registers test_load_store_roundtrip test_arithmetic test_reset_mid_traffic \
               test_halt_drain_reset
RAND_SEEDS  := 1 2
VRAND_SEED  := 3
RAND_TESTS   = $(foreach build,$(TOP_BUILDS),$(foreach seed,$(RAND_SEEDS),\
                 $(addprefix test-rand-$(build)-,$(addsuffix -s$(seed),$(RAND_CASES)))))
VRAND_TESTS  = $(foreach build,$(VTOP_BUILDS),$(addprefix test-vrand-$(build)-,$(RAND_CASES)))

.PHONY: $(RAND_TESTS) $(VRAND_TESTS) test-rand test-vrand

# build, test, seed
define RAND_CASE_RULE
test-rand-$(1)-$(2)-s$(3):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) rand_$(1)_$(2)_s$(3) $$(SIM_RUN) --random-start $(3) \
	  --random-module rp_top --top rp_tb_top --module test_top --testcase $(2) -f dv/tb/rp_tb.f \
	  --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests --pythonpath dv/model \
	  --build $$(BUILD_DIR)/rand_$(1)_$(2)_s$(3) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(RAND_CASES),$(foreach seed,$(RAND_SEEDS),\
  $(eval $(call RAND_CASE_RULE,$(build),$(case),$(seed))))))
$(foreach build,$(VTOP_BUILDS),$(foreach case,$(RAND_CASES),\
  $(eval $(call VTOP_CASE_RULE,$(build),$(case),vrand,--random-start $(VRAND_SEED)))))

test-rand: $(RAND_TESTS)
	@true

test-vrand: $(VRAND_TESTS)
	@true

# -----------------------------------------------------------------------------
# Test sets
# -----------------------------------------------------------------------------
# CI runs every unit test and every top-level case once, one seed of each
# random family, and the macro models on two top-level cases. A case that CI
# runs on one build, simulator or RAM model repeats on the others in make
# test-full, which runs the rest, so every target above stays in one of the
# two sets.

# Top-level cases of CI on W32 layout; every other case runs on W64 layout. The
# busy slots of W32 layout, one simulation per N, are a measurement and run in the
# extended set.
TOP_CI_W32 := test_registers test_invalid_reasons test_tensor_with_selects test_ring_wrap test_poison \
              test_store_error test_ecc_inject test_halt_drain_reset test_ntt_then_add \
              test_failed_ntt_poisons_intt test_memory_and_row_reuse
TOP_SEEDS  := test_random_stream_seed2_backpressure test_random_stream_seed3_latency
TOP_LONG   := test_random_stream_seed1 test_dma_rate test_dma_rate_offset
TOP_CI_W64 := $(TOP_LONG) $(filter-out $(TOP_LONG) $(TOP_SEEDS) test_busy_slots $(TOP_CI_W32),$(TOP_CASES))
TOP_CI     := $(addprefix test-top-w64_layout-,$(TOP_CI_W64)) $(addprefix test-top-w32_layout-,$(TOP_CI_W32))
BUSY_CI    := $(addprefix test-busy-w32_layout-,12 11 10)
FULL_CI    := test-top-w64-test_registers test-top-w32-test_registers

# Two transform cases run in CI with the macro models only, the others plain only. The
# throughput case is a measurement and runs in the extended set.
NTT_MACRO_CI := test_mixed_stream test_skip_and_error
NTT_LONG     := test_throughput test_dependent_chains
NTT_CI       := test-ntt-test_dependent_chains $(addsuffix -macros,$(addprefix test-ntt-,$(NTT_MACRO_CI))) \
                $(addprefix test-ntt-,$(filter-out $(NTT_LONG) $(NTT_MACRO_CI),$(NTT_CASES)))
MACRO_CI     := $(addsuffix -macros,test-top-w64_layout-test_load_store_roundtrip test-top-w32_layout-test_arithmetic)

# Verilator on W32 layout, from one compiled model
VTOP_CI_CASES := test_registers test_arithmetic test_load_store_roundtrip test_reset_mid_traffic \
                 test_invalid_reasons
VTOP_CI       := $(addprefix test-vtop-w32_layout-,$(VTOP_CI_CASES))
VRAND_CI      := $(addprefix test-vrand-w32_layout-,test_registers test_halt_drain_reset)

# The Verilator runs of CI go through a make of their own. make -j comes back to
# a target that waits for its model only after it has started every other one,
# and the sub-make starts them as soon as the model is built.
.PHONY: test-vtop-ci
test-vtop-ci:
	@$(MAKE) --no-print-directory $(VTOP_CI) $(VRAND_CI)

CI_TESTS += test-vtop-ci $(NTT_CI) $(TOP_CI) $(MACRO_CI) $(FULL_CI) \
            $(MODEL_TESTS) $(filter-out test-ntt,$(UNIT_TESTS)) test-sim-rule
EXTENDED_TESTS += $(BUSY_CI)
CI_ALL   := $(CI_TESTS) $(VTOP_CI) $(VRAND_CI)

# the rest of the suite
ALL_TESTS := $(MODEL_TESTS) $(filter-out test-ntt,$(UNIT_TESTS)) $(NTT_TESTS) $(TOP_TESTS) \
             $(MACRO_TESTS) $(VTOP_SHORT) $(RAND_TESTS) $(VRAND_TESTS)
EXTENDED_TESTS += $(filter-out $(CI_ALL),$(ALL_TESTS))

# named groups of the extended set
.PHONY: test-seeds test-macros test-vtop
STREAM_TESTS := $(foreach build,$(TOP_BUILDS),$(addprefix test-top-$(build)-,$(filter test_random_stream_%,$(TOP_CASES))))

test-seeds: $(filter-out $(CI_ALL),$(STREAM_TESTS) $(RAND_TESTS) $(VRAND_TESTS))
	@true

test-macros: $(MACRO_TESTS)
	@true

test-vtop: $(VTOP_TESTS)
	@true

# -----------------------------------------------------------------------------
# Full-size measurements, outside CI
# -----------------------------------------------------------------------------

.PHONY: perf
perf:
	$(MAKE) -k test-top-w64-test_busy_slots BUSY_LOG_N=10,12,14,16
	$(MAKE) -k test-top-w32-test_busy_slots BUSY_LOG_N=10,12,14,16
	$(MAKE) -k test-top-w64-test_dma_rate test-top-w32-test_dma_rate
	$(MAKE) -k test-top-w64-test_dma_rate_offset test-top-w32-test_dma_rate_offset
	$(MAKE) -k perf-ntt-0 perf-ntt-1

# transform throughput at full size with the behavioural lane model of the unit testbench
perf-ntt-%:
	RP_NTT_BIG=1 $(SIM_RUN) --top tb_ntt --module test_ntt --testcase test_throughput \
	  -f $(RTL_DIR)/rp_lane.f -f $(RTL_DIR)/rp_ntt.f --source dv/unit/ntt/tb_lane_model.sv \
	  --source dv/unit/ntt/tb_ntt.sv --pythonpath dv/unit/ntt --param CFG_SEL=$* --param LANE_MODEL=1 \
	  --build $(BUILD_DIR)/perf_ntt_$*
