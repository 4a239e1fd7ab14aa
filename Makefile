# =============================================================================
# Makefile : lint, tests, coverage, proofs, mutants, synthesis and layout
# =============================================================================

PY      ?= python3
BUILDS  := w64 w32 w64_layout w32_layout
STEP    := dv/scripts/ci_step.sh
RTL_F   := rtl/rp_top.f
KNOWN   := dv/known_failures.txt

FLOW_HOME ?= /opt/orfs/flow

include tools/tools.mk

# cfg_sel of each build in the testbenches
CFG_SEL_w64        := 0
CFG_SEL_w32        := 1
CFG_SEL_w64_layout := 2
CFG_SEL_w32_layout := 3

.PHONY: all ci lint test test-full elab mutants formal synth synth-layout synth-units synth-units-all summary \
        clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# -----------------------------------------------------------------------------

lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

# Verilator takes 6.4 GB (W32) and 8.8 GB (W64) for a full-size build since the conversion array
# joined, so the two full-size runs take turns on a lock to keep make -j within memory (known issue K16).
LINT_LOCK = $(if $(filter w64 w32,$*),flock build/lint_full.lock)

lint-verilator-%:
	@$(STEP) lint_verilator_$* $(LINT_LOCK) verilator --lint-only -Wall -Irtl rtl/lint.vlt -F $(RTL_F) \
	  rtl/builds/rp_top_$*.sv --top-module rp_top_$*

lint-slang-%:
	@$(STEP) lint_slang_$* slang -Irtl -F $(RTL_F) rtl/builds/rp_top_$*.sv --top rp_top_$*

# -----------------------------------------------------------------------------
# Elaboration by synthesis: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@$(STEP) elab_$* $(call ELAB_BUILD,$*)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# Each .mk file appends its targets to one of the sets (dv/tests.mk tells how).
CI_TESTS       :=
EXTENDED_TESTS :=

include dv/tests.mk
include dv/tests_errors.mk
include dv/tests_scale.mk
include dv/tests_prng.mk
include dv/tests_auto.mk
include dv/tests_ksw.mk
include dv/tests_review.mk
include dv/tests_perf.mk
include dv/tests_auto_unit.mk
include dv/tests_queues.mk
include dv/tests_hoist.mk
include dv/tests_klss.mk
include dv/tests_behz.mk
include dv/tests_behz_system.mk
include dv/tests_link.mk
include dv/coverage.mk

.PHONY: test-full

# Longest steps first, because make -j starts the targets of a list in its order and the short
# ones then fill the cores around them. The coverage model comes first, because about fifty runs
# wait for it (CPU seconds of each step in doc/verification.rst, section CI and extended runs).
CI_FIRST := cov-model-w32_layout cov-test-bconv-w64_layout-macros cov-test-dma-macros cov-test-cmd \
            cov-test-err-w32_layout-test_errors_seed6_keyed_backpressure \
            cov-test-auto-w32_layout-test_auto_coefficient_domain cov-test-bconv-w32_layout-macros \
            cov-test-queue-w32_layout-test_short_command_burst test-exact-count-ci cov-model-ntt \
            test-auto-w64_layout-test_auto_coefficient_domain cov-test-ew \
            test-auto-unit-w64-16 cov-test-auto-w32_layout-test_auto_n_changes cov-test-prng-w32_layout \
            cov-test-lane cov-model-ntt-full test-exact-ci test-top-w64_layout-test_random_stream_seed1
CI_TESTS := $(foreach target,$(CI_FIRST),$(filter $(target),$(CI_TESTS))) $(filter-out $(CI_FIRST),$(CI_TESTS))

# read after every include, because prerequisites are expanded as the rule is read
test: $(CI_TESTS)

test-full: test $(EXTENDED_TESTS)
	@true

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------

ifneq ($(wildcard dv/formal/formal.mk),)
include dv/formal/formal.mk
else
formal:
	@$(STEP) formal_missing sh -c 'echo "dv/formal/formal.mk is missing"; exit 1'
endif

include dv/protocol.mk

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line test bugs, each applied to a copy
# -----------------------------------------------------------------------------

# One target per row, so make -j schedules the rows with the tests. A row
# whose test runs past the runner's limit fails; the step limit lies beyond it.
# The rows of the slowest unit testbenches come first (the test is the last field).
MUTANT_SLOW := test-hoist-set-w32_layout test-bconv-w64_layout test-dma test-cmd test-csr
MUTANT_IDS  := $(shell awk -F, '/^M[0-9]/ {print (index(" $(MUTANT_SLOW) ", " " $$NF " ") ? 0 : 1), $$1}' \
                 dv/mutants/mutants.csv | sort -s -k1,1n | cut -d' ' -f2)
MUTANT_RUNS := $(addprefix mutant-,$(MUTANT_IDS))

.PHONY: $(MUTANT_RUNS)

mutants: $(MUTANT_RUNS)

# a static pattern rule, because make looks for no pattern rule for a phony target
$(MUTANT_RUNS): mutant-%:
	@RP_STEP_LIMIT=3700 $(STEP) mutant_$* $(PY) dv/mutants/run_mutants.py --table dv/mutants/mutants.csv \
	  --only $* --jobs 1 --timeout 3600

# -----------------------------------------------------------------------------
# Synthesis (outside CI)
# -----------------------------------------------------------------------------

synth: $(addprefix synth-,w64 w32)

synth-layout: $(addprefix synth-,w64_layout w32_layout)

# a whole build, e.g. make synth-w64_layout
synth-%:
	$(SYNTH_RUN) rp_top_$* build/synth/$* -F $(RTL_F) rtl/builds/rp_top_$*.sv

SYN_F := syn/wrappers/rp_syn.f

# one module of the design at its default (W64 full) configuration, e.g. make synth-unit-rp_lane_slice
synth-unit-%:
	$(SYNTH_RUN) $* build/synth/unit_$* -F $(RTL_F) -F $(SYN_F)

# a module of one build through its wrapper in syn/wrappers, e.g. make synth-ntt-w64
SYNTH_WRAPPED := lane lane_ctrl ew ntt twf spad dma dma_port cmd csr scale bconv auto prng \
                 bconv_col bconv_ctrl bconv_result

define SYNTH_WRAP_RULE
synth-$(1)-%:
	$$(SYNTH_RUN) rp_$(1)_syn build/synth/$(1)_$$* -F $$(RTL_F) -F $$(SYN_F) -G CFG_SEL=$$(CFG_SEL_$$*)
endef

$(foreach unit,$(SYNTH_WRAPPED),$(eval $(call SYNTH_WRAP_RULE,$(unit))))

# the units of the results table, one after another
synth-units: synth-lane-w64 synth-lane-w32 synth-ntt-w64 synth-ntt-w32 synth-twf-w64 synth-twf-w32 \
             synth-ew-w64 synth-ew-w32 synth-lane_ctrl-w64 synth-lane_ctrl-w32

# every unit at full size on both builds
SYNTH_MORE := spad dma dma_port cmd csr auto prng scale bconv

# rp_bconv at full size grew past 12 GB before, so its runs stop at a set size unless SYNTH_MEM_GB
# is given. The W64 run is given 13 GB, which the shared machine has only when at least 16 GB are
# free as it starts.
synth-bconv-w64: export SYNTH_MEM_GB ?= 13
synth-bconv-w32: export SYNTH_MEM_GB ?= 12

synth-units-all: synth-units synth-bconv-parts $(foreach unit,$(SYNTH_MORE),synth-$(unit)-w64 synth-$(unit)-w32)

# rp_bconv at full size by its parts: one column, the control without its
# columns, and the result rows inside that control
SYNTH_BCONV_PARTS := bconv_col bconv_ctrl bconv_result

synth-bconv-parts: $(foreach unit,$(SYNTH_BCONV_PARTS),synth-$(unit)-w64 synth-$(unit)-w32)

# -----------------------------------------------------------------------------
# Layout (outside CI)
# -----------------------------------------------------------------------------
# The layout-size builds go through the router unit by unit at their layout
# configuration, from one config.mk per build in syn/pnr and syn/rp_clock.sdc.
# Each unit is synthesized with the stages that guide the equivalence check.
# A whole layout-size top is about 1.5 (W32) to 2.6 (W64) million cells, past
# what the router and the simulator take in the memory of the shared machine.
# A flow that fails leaves its netlist behind, so the rule deletes it to have
# the next make run the flow again.

LAYOUT_BUILDS := w64_layout w32_layout
PNR_UNITS     := csr cmd dma spad lane_ctrl ntt ew lane scale bconv auto prng link

# Units past 40,000 cells are laid out by their repeated parts, each through
# its own wrapper: one lane slice, one conversion column and one SHAKE128 core.
# The logic around the parts goes through runs of its own:
#   lane_one     rp_lane at the build's configuration with one lane: the
#                constant store, the constant pipeline and the valid and tag
#                stages beside one slice
#   bconv_ctrl   rp_bconv without its columns: pass intake, read issue, the
#                term sequencer, the y, key and result buffers, the shared
#                operands and completion, with the column signals as ports
#   prng_sampler one of the twelve rejection samplers of rp_prng, with its
#                chunk buffers
#   prng_seq     the key stream sequencer of rp_prng: micro-operation intake,
#                credits, prime store, chunk jobs and completion
#   prng_writer  the chunk writer of rp_prng with two slots in place of
#                twelve: reorder pick-up, row assembly, bank placement and
#                the scratchpad request
#   prng_one     rp_prng at the build's configuration with one core: the
#                abort register, absorb block and load select around the
#                sequencer, one core, its two samplers and a writer of two
#                slots
# The writer reads the chunks of every sampler (98,304 bits over twelve slots
# at W64), so its run takes the chunks of one core's two streams as ports.
PNR_PARTS     := lane_slice bconv_col prng_core lane_one bconv_ctrl prng_sampler prng_seq prng_writer \
                 prng_one
PNR_RUNS      := csr cmd dma spad lane_ctrl ntt ew lane_slice lane_one scale bconv_col bconv_ctrl auto \
                 prng_core prng_sampler prng_seq prng_writer prng_one link
DESIGN_FILES  := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f syn/wrappers/*.sv syn/rp_clock.sdc)
PNR_REPORT    := $(PY) syn/rp_pnr_report.py

# An equivalence run without an answer after EQ_WALL seconds fails.
export EQ_WALL    ?= 1200
export EQ_THREADS ?= 2

.PHONY: pnr equiv test-gate

pnr: $(addprefix pnr-,$(LAYOUT_BUILDS))

equiv: $(addprefix equiv-,$(LAYOUT_BUILDS))

# e.g. make pnr-csr-w64_layout, make equiv-csr-w64_layout
define PNR_RULE
PNR_NET_$(1)_$(2) := build/pnr/$(2)_$(1)/flow/results/asap7/rp_$(1)_syn/base/6_final.v

build/pnr/$(2)_$(1)/synth/rp_$(1)_syn.v: $$(DESIGN_FILES)
	rm -rf build/pnr/$(2)_$(1)/synth
	SYNTH_STAGES=1 $$(SYNTH_RUN) rp_$(1)_syn build/pnr/$(2)_$(1)/synth -F $$(RTL_F) -F $$(SYN_F) \
	  -G CFG_SEL=$$(CFG_SEL_$(2))

$$(PNR_NET_$(1)_$(2)): build/pnr/$(2)_$(1)/synth/rp_$(1)_syn.v syn/pnr/$(2)/config.mk syn/pnr/rp_layout.mk
	$$(PNR_RUN) syn/pnr/$(2)/config.mk rp_$(1)_syn $$< build/pnr/$(2)_$(1)/flow || { rm -f $$@; exit 1; }

.PHONY: pnr-$(1)-$(2) equiv-$(1)-$(2)

pnr-$(1)-$(2): $$(PNR_NET_$(1)_$(2))
	$$(PNR_REPORT) build/pnr/$(2)_$(1)/flow

equiv-$(1)-$(2): $$(PNR_NET_$(1)_$(2))
	$$(EQ_RUN) rp_$(1)_syn $$< build/pnr/$(2)_$(1)/synth/stages build/pnr/$(2)_$(1)/equiv \
	  -F $$(RTL_F) -F $$(SYN_F) -G CFG_SEL=$$(CFG_SEL_$(2))
endef

$(foreach build,$(LAYOUT_BUILDS),$(foreach unit,$(PNR_UNITS) $(PNR_PARTS),$(eval $(call PNR_RULE,$(unit),$(build)))))

# rp_dma holds 576 small macros, which leave few free rows for the hold buffers
# that the clock tree's skew calls for, so its core is set a tenth larger.
$(PNR_NET_dma_w64_layout) $(PNR_NET_dma_w32_layout): export RP_UTILIZATION = 0.40

# Hold repair stops at zero slack after the tree, and the detailed routes of
# rp_dma took up to 1.3 ps from a register to a store buffer macro at BC. Its
# hold repair therefore aims 20 ps past zero.
$(PNR_NET_dma_w64_layout) $(PNR_NET_dma_w32_layout): export HOLD_SLACK_MARGIN = 20

# rp_ntt holds over 200 register files, each with all its pins on one side
# edge. The macro placer packed them into solid blocks with pin edges 4 um
# from their neighbours, and global routing of that W64 layout was still
# 19,216 tracks short after rip-up when it was stopped. The macros are
# stacked in back-to-back columns instead, pins facing channels of about
# 30 um, for which the core is larger.
RP_NTT_NETS := $(PNR_NET_ntt_w64_layout) $(PNR_NET_ntt_w32_layout)
$(RP_NTT_NETS): syn/pnr/rp_macro_columns.tcl
$(RP_NTT_NETS): export RP_UTILIZATION = 0.35
$(RP_NTT_NETS): export MACRO_PLACEMENT_TCL = $(CURDIR)/syn/pnr/rp_macro_columns.tcl

# every run of a build; the report lists all of them and fails on any miss
define PNR_BUILD_RULE
.PHONY: pnr-$(1) equiv-$(1) pnr-report-$(1)

pnr-$(1): $(foreach unit,$(PNR_RUNS),$$(PNR_NET_$(unit)_$(1)))
	$$(PNR_REPORT) $(foreach unit,$(PNR_RUNS),build/pnr/$(1)_$(unit)/flow)

pnr-report-$(1):
	$$(PNR_REPORT) $(foreach unit,$(PNR_RUNS),build/pnr/$(1)_$(unit)/flow)

equiv-$(1): $(foreach unit,$(PNR_RUNS),equiv-$(unit)-$(1))
endef

$(foreach build,$(LAYOUT_BUILDS),$(eval $(call PNR_BUILD_RULE,$(build))))

# -----------------------------------------------------------------------------
# Gate-level test (outside CI)
# -----------------------------------------------------------------------------
# The synthesized netlist of a whole layout-size build, with the RAM macro
# models of rtl/sim, in two runs:
#   test-gate-x-<build>     the register test from X in the simulator, with the
#                           kit's cell models; the harness asserts that every
#                           valid, ready and interrupt output is known at every
#                           clock edge after reset
#   test-gate-vrun-<build>  one limb at N = 2^10 through load, ntt, store, intt
#                           and store, compiled under Verilator from a random
#                           two-state start; inputs and outputs are files,
#                           written and checked against the model by
#                           dv/tests/rp_gate_case.py, and the harness's cycle
#                           watchdog fails the run
# Synthesis keeps every module of the RTL, each built once for all its
# instances. Verilator reads the netlist as synthesis writes it with the
# function of each cell from its liberty entry in place of the cell, module by
# module (TOP.hier.sv), because the kit's register models do not clock under
# Verilator. The repeated modules of that netlist that gate_blocks.py picks are
# verilated as hierarchy blocks, each once for all its instances, GATE_THREADS
# at a time and about 2 GB each on W64 layout. The netlist goes to
# build/synth/<build>_hier, apart from the flat one of make synth-<build>.
# test-gate-run-<build> runs test_one_limb_ntt_intt from a random two-state
# start in the simulator, at about one cycle per second on the whole netlist.
# test-gate-vrun-rtl-<build> runs the file-driven case on the RTL.
#
# The simulator's compile of a whole netlist and Verilator's take the lock
# BIGMEM_LOCK, so that only one such run holds its memory at a time; peak
# memory and wall time go to .usage files beside the runs.

GATE_CASE      := test_one_limb_ntt_intt
GATE_X_CASE    := test_registers
CELL_MODEL     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     := $(wildcard $(CELL_MODEL)/*RVT*.v) $(CELL_MODEL)/empty.v
BIGMEM_LOCK    ?= build/bigmem.lock
GATE_LOCK       = flock $(BIGMEM_LOCK)
GATE_SEED      ?= 1
GATE_CYCLES    ?= 100000
GATE_OPT       ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
GATE_VERILATOR  = verilator --cc --exe --main --timing --top-module rp_tb_gate_run --timescale 1ns/1ps \
                  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style --verilate-jobs $(GATE_THREADS) \
                  --protect-ids --output-groups 64
GATE_HIER       = --hierarchical --build-jobs $(GATE_THREADS)
GATE_BLOCKS    := dv/scripts/gate_blocks.py
GATE_BLOCK_MB  ?= 0.3
GATE_HARNESS   := dv/tb/rp_tb_gate_run.sv dv/tb/rp_tb_gate_mem.sv dv/tb/rp_tb_gate_run.f
GATE_VRUN_ARGS  = +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) +cycles=$(GATE_CYCLES)

test-gate: $(addprefix test-gate-,$(LAYOUT_BUILDS))

define GATE_RULE
build/synth/$(1)_hier/rp_top_$(1).v: $$(DESIGN_FILES)
	SYNTH_HIER=1 $$(SYNTH_RUN) rp_top_$(1) build/synth/$(1)_hier -F $$(RTL_F) rtl/builds/rp_top_$(1).sv

.PHONY: test-gate-$(1) test-gate-x-$(1) test-gate-run-$(1) test-gate-vrun-$(1) test-gate-vrun-rtl-$(1)

test-gate-$(1): test-gate-x-$(1) test-gate-vrun-$(1)

test-gate-x-$(1): build/synth/$(1)_hier/rp_top_$(1).v
	@mkdir -p $$(BUILD_DIR)
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(GATE_LOCK) $$(STEP) gate_x_$(1) \
	  /usr/bin/time -v -o $$(BUILD_DIR)/gate_x_$(1).usage $$(GATE_RUN) --top rp_tb_gate --module test_top \
	  --testcase $$(GATE_X_CASE) -f dv/tb/rp_tb_gate.f -f rtl/sim/rp_macros.f --define RP_GATE_TOP=rp_top_$(1) \
	  $$(addprefix --source ,$$(GATE_CELLS) $$<) --pythonpath dv/tests --pythonpath dv/model \
	  --build $$(BUILD_DIR)/gate_x_$(1) --known $$(KNOWN) --tag $(1)

test-gate-run-$(1): build/synth/$(1)_hier/rp_top_$(1).v | test-gate-x-$(1)
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(GATE_LOCK) $$(STEP) gate_$(1) $$(GATE_RUN) --top rp_tb_gate --module test_top \
	  --testcase $$(GATE_CASE) -f dv/tb/rp_tb_gate.f -f rtl/sim/rp_macros.f --define RP_GATE_TOP=rp_top_$(1) \
	  $$(addprefix --source ,$$(GATE_CELLS) $$<) --pythonpath dv/tests --pythonpath dv/model \
	  --random-start 1 --random-module rp_top_$(1) --build $$(BUILD_DIR)/gate_$(1) --known $$(KNOWN) --tag $(1)

# the Verilator model of the netlist, rebuilt when the netlist or the harness
# changes; Verilator, with the hierarchy blocks, ends before the C++ compile
# starts, so that the two do not hold their memory at once, and takes the lock
$$(BUILD_DIR)/gate_vrun_$(1)/model/Vrp_tb_gate_run: build/synth/$(1)_hier/rp_top_$(1).v $$(GATE_HARNESS) $$(GATE_BLOCKS)
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@$$(PY) $$(GATE_BLOCKS) build/synth/$(1)_hier/rp_top_$(1).hier.sv rp_top_$(1) $$(@D).blocks.vlt --min-mb $$(GATE_BLOCK_MB)
	@RP_STEP_LIMIT=7200 $$(GATE_LOCK) $$(STEP) gate_verilate_$(1) /usr/bin/time -v -o $$(@D).verilate.usage \
	  $$(GATE_VERILATOR) $$(GATE_HIER) -Mdir $$(@D) +define+RP_GATE_TOP=rp_top_$(1) $$(@D).blocks.vlt rtl/rp_pkg.sv \
	  -F dv/tb/rp_tb_gate_run.f -F rtl/sim/rp_macros.f build/synth/$(1)_hier/rp_top_$(1).hier.sv
	@RP_STEP_LIMIT=7200 $$(STEP) gate_compile_$(1) /usr/bin/time -v -o $$(@D).compile.usage \
	  $$(MAKE) -C $$(@D) -f Vrp_tb_gate_run.mk -j $$(GATE_THREADS) $$(GATE_OPT)

test-gate-vrun-$(1): $$(BUILD_DIR)/gate_vrun_$(1)/model/Vrp_tb_gate_run
	@RP_STEP_LIMIT=7200 $$(STEP) gate_vrun_$(1) $$(PY) dv/tests/rp_gate_case.py run --cfg-sel $$(CFG_SEL_$(1)) \
	  --dir $$(BUILD_DIR)/gate_vrun_$(1)/case --model $$< $$(GATE_VRUN_ARGS)

$$(BUILD_DIR)/gate_vrun_rtl_$(1)/model/Vrp_tb_gate_run: $$(DESIGN_FILES) $$(GATE_HARNESS)
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@$$(STEP) gate_verilate_rtl_$(1) $$(GATE_VERILATOR) -Mdir $$(@D) +define+RP_GATE_TOP=rp_top_$(1) -Irtl \
	  -F $$(RTL_F) rtl/builds/rp_top_$(1).sv -F dv/tb/rp_tb_gate_run.f
	@$$(STEP) gate_compile_rtl_$(1) $$(MAKE) -C $$(@D) -f Vrp_tb_gate_run.mk -j $$(GATE_THREADS) $$(GATE_OPT)

test-gate-vrun-rtl-$(1): $$(BUILD_DIR)/gate_vrun_rtl_$(1)/model/Vrp_tb_gate_run
	@$$(STEP) gate_vrun_rtl_$(1) $$(PY) dv/tests/rp_gate_case.py run --cfg-sel $$(CFG_SEL_$(1)) \
	  --dir $$(BUILD_DIR)/gate_vrun_rtl_$(1)/case --model $$< $$(GATE_VRUN_ARGS)
endef

$(foreach build,$(LAYOUT_BUILDS),$(eval $(call GATE_RULE,$(build))))

# rp_dma alone, the unit that drives both AXI4 ports: its synthesized netlist
# from X in the DMA testbench, with the traffic that begins the round trip
define GATE_UNIT_RULE
.PHONY: test-gate-unit-dma-$(1)

test-gate-unit-dma-$(1): build/pnr/$(1)_dma/synth/rp_dma_syn.v
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) gate_unit_dma_$(1) $$(GATE_RUN) --top tb_dma --module test_dma_gate \
	  -f dv/unit/dma/tb_dma_gate.f -f rtl/sim/rp_macros.f --param CFG_SEL=$$(CFG_SEL_$(1)) \
	  $$(addprefix --source ,$$(GATE_CELLS) $$<) --pythonpath dv/unit/dma --pythonpath dv/model \
	  --build $$(BUILD_DIR)/gate_unit_dma_$(1) --known $$(KNOWN) --tag $(1)
endef

$(foreach build,$(LAYOUT_BUILDS),$(eval $(call GATE_UNIT_RULE,$(build))))

# rp_cmd, which drives the descriptor reads and ct micro-operations of rp_dma:
# its synthesized netlist from X in lockstep with the RTL in the command testbench
define GATE_CMD_RULE
.PHONY: test-gate-unit-cmd-$(1)

test-gate-unit-cmd-$(1): build/pnr/$(1)_cmd/synth/rp_cmd_syn.v
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) gate_unit_cmd_$(1) $$(GATE_RUN) --top tb_cmd --module test_cmd_gate \
	  -f dv/unit/cmd/tb_cmd_gate.f -f rtl/sim/rp_macros.f --define RP_GATE_CMD=$$(CFG_SEL_$(1)) \
	  $$(addprefix --source ,$$(GATE_CELLS) $$<) --pythonpath dv/unit/cmd --pythonpath dv/model \
	  --build $$(BUILD_DIR)/gate_unit_cmd_$(1) --known $$(KNOWN) --tag $(1)
endef

$(foreach build,$(LAYOUT_BUILDS),$(eval $(call GATE_CMD_RULE,$(build))))

# -----------------------------------------------------------------------------
# CI
# -----------------------------------------------------------------------------

JOBS ?= $(shell nproc)

# The tests come first in one make -j, longest first, and the mutants follow the
# other checks, so their rows fill the cores that the longest tests leave free. A row that left no record fails, and
# so does a proof set that left none. The coverage report merges the coverage
# runs of make test once they have all finished.
ci:
	@rm -rf build/ci_counts.txt build/logs
	@find build -name coverage.dat -delete -o -name cover_points.json -delete 2> /dev/null; true
	-@$(MAKE) --no-print-directory -k -j$(JOBS) test lint elab formal mutants
	@ran=$$(grep -c '^mutant_' build/ci_counts.txt); [ "$$ran" -eq $(words $(MUTANT_IDS)) ] || { \
	  echo "FAIL mutants: $$ran of $(words $(MUTANT_IDS)) rows recorded"; \
	  echo "mutants_recorded 0 1 0s" >> build/ci_counts.txt; }
	@grep -q '^formal_' build/ci_counts.txt || { echo "FAIL formal: no proof recorded"; \
	  echo "formal_recorded 0 1 0s" >> build/ci_counts.txt; }
	-@$(MAKE) --no-print-directory coverage-report
	@dv/scripts/ci_summary.sh

summary:
	@dv/scripts/ci_summary.sh

clean:
	rm -rf build
