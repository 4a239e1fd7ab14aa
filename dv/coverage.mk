# =============================================================================
# coverage.mk : line, branch and cover-point coverage under Verilator
# =============================================================================
# A coverage run is an existing test target run under Verilator with coverage
# instead of the simulator: cov-<target> runs <target> with SIM_RUN swapped. The
# top-level targets share one coverage model per layout build. CI runs a share of
# its targets this way (COV_SWAP below); their simulator runs move to the
# extended set, so the suite keeps every test.

COV_DIR        ?= build/cov
COV_JOBS       ?= 2
COV_MODEL_JOBS ?= 2
COV_BUILDS     := w64_layout w32_layout
COV_UNIT_SIM    = $(VSIM_RUN) --coverage --jobs $(COV_JOBS)
COV_TOP_SIM     = $(VSIM_RUN) --coverage --prebuilt --model $(COV_DIR)/top_$(1)/model
COV_MODELS     := $(addprefix cov-model-,$(COV_BUILDS))
# a step that compiles a model may take longer than a test
COV_LIMIT      := 3600

.PHONY: coverage coverage-report $(COV_MODELS)

# -----------------------------------------------------------------------------
# Models and runs
# -----------------------------------------------------------------------------

# The bound cover points on FIFOs, queues and window credits go into the top-level models and
# into the rp_cmd and rp_dma unit testbenches, which can hold a consumer or a bus channel that the
# top level cannot.
COV_BIND := --source dv/tb/rp_cov_bind.sv

$(COV_MODELS): cov-model-%:
	@RP_STEP_LIMIT=$(COV_LIMIT) $(STEP) cov_model_$* $(VSIM_RUN) --coverage --build-only --top rp_tb_top --module test_top \
	  -f dv/tb/rp_tb.f $(COV_BIND) --param CFG_SEL=$(CFG_SEL_$*) \
	  --build $(COV_DIR)/top_$*/model --jobs $(COV_MODEL_JOBS)

# a unit testbench, compiled in its own folder under COV_DIR
cov-%:
	@RP_STEP_TAG=cov RP_STEP_LIMIT=$(COV_LIMIT) $(MAKE) --no-print-directory $* BUILD_DIR=$(COV_DIR) SIM_RUN="$(COV_UNIT_SIM)" \
	  UNIT_BIND="$(COV_BIND)"

# a top-level target of one layout build, on that build's model
define COV_TOP_RULE
cov-$(2): cov-model-$(1)
	@RP_STEP_TAG=cov $$(MAKE) --no-print-directory $(2) BUILD_DIR=$$(COV_DIR) \
	  SIM_RUN="$$(call COV_TOP_SIM,$(1))"
endef

# top-level targets of both layout builds that a coverage run can take
# The busy-slot runs stay on the simulator, because they are the longest runs in cycles. The
# macro-model runs stay there too, because the shared coverage model holds no macro model.
COV_TOP_TARGETS = $(filter-out test-auto-unit-% test-scale-unit-% %-macros,$(filter test-top-% test-ksw-% \
                    test-auto-% test-scale-% test-err-% test-rand-% test-queue-% test-hoist-%,$(CI_TESTS) \
                    $(EXTENDED_TESTS)))
COV_TOP_OF      = $(filter $(foreach family,top ksw auto scale err rand queue hoist,test-$(family)-$(1)-%),\
                    $(COV_TOP_TARGETS))
COV_CI_OF       = $(filter $(call COV_TOP_OF,$(1)),$(CI_TESTS))

# the transform testbench, one model for its cases
COV_NTT_CASES := $(filter-out $(NTT_LONG) $(NTT_MACRO_CI),$(NTT_CASES))

.PHONY: cov-model-ntt

cov-model-ntt:
	@RP_STEP_LIMIT=$(COV_LIMIT) $(STEP) cov_model_ntt $(VSIM_RUN) --coverage --build-only --top tb_ntt --module test_ntt \
	  -f $(RTL_DIR)/rp_lane.f -f $(RTL_DIR)/rp_ntt.f --source dv/unit/ntt/tb_lane_model.sv \
	  --source dv/unit/ntt/tb_ntt.sv --build $(COV_DIR)/ntt --jobs $(COV_MODEL_JOBS)

$(addprefix cov-test-ntt-,$(COV_NTT_CASES)): cov-test-ntt-%: cov-model-ntt
	@RP_STEP_TAG=cov $(MAKE) --no-print-directory test-ntt-$* BUILD_DIR=$(COV_DIR) \
	  SIM_RUN="$(VSIM_RUN) --coverage --prebuilt --model $(COV_DIR)/ntt"

# The transform engine packs limbs into one tile only where a limb has fewer rows than a tile,
# which no layout-size build has, so one case runs at W64 full with the behavioural lanes. That
# case runs for about a second, so its model is compiled without optimization (--quick-build).
.PHONY: cov-model-ntt-full cov-test-ntt-full-test_limb_groups

cov-model-ntt-full:
	@RP_STEP_LIMIT=$(COV_LIMIT) $(STEP) cov_model_ntt_full $(VSIM_RUN) --coverage --build-only --top tb_ntt \
	  --module test_ntt -f $(RTL_DIR)/rp_lane.f -f $(RTL_DIR)/rp_ntt.f --source dv/unit/ntt/tb_lane_model.sv \
	  --source dv/unit/ntt/tb_ntt.sv --param CFG_SEL=0 --param LANE_MODEL=1 --build $(COV_DIR)/ntt_full \
	  --jobs $(COV_MODEL_JOBS) --quick-build

cov-test-ntt-full-test_limb_groups: cov-model-ntt-full
	@RP_STEP_TAG=cov_full $(MAKE) --no-print-directory test-ntt-test_limb_groups BUILD_DIR=$(COV_DIR)/full \
	  SIM_RUN="$(VSIM_RUN) --coverage --prebuilt --model $(COV_DIR)/ntt_full"

# -----------------------------------------------------------------------------
# Share of CI under coverage
# -----------------------------------------------------------------------------
# The exponent sweep of the automorphism leaves CI for the extended set: at N = 2^10 it
# was the longest target of CI, and the other automorphism cases of CI run on both builds.

COV_LEAVE_CI  := test-auto-w64_layout-exponents-10 test-auto-w32_layout-exponents-10
CI_TESTS      := $(filter-out $(COV_LEAVE_CI),$(CI_TESTS))
EXTENDED_TESTS += $(COV_LEAVE_CI)

# The units below run in CI under coverage alone. Their simulator and macro-model runs, and
# test-prng-w64_layout, are in make test-full; the mutant rows still run their simulator targets.

COV_UNITS     := test-lane test-ew test-spad test-ram-map test-dma test-fifo test-cmd test-csr \
                 test-scale-unit-w64_layout test-scale-unit-w32_layout test-bconv-w64_layout \
                 test-bconv-w32_layout test-auto-unit-w64_layout test-auto-unit-w32_layout \
                 test-prng-w32_layout test-link-w32_layout-t3 test-link-w64_layout-t3 \
                 $(addprefix test-ntt-,$(COV_NTT_CASES))

# random-start cases on a layout build's coverage model, seed VRAND_SEED
define COV_VRAND_RULE
cov-vrand-$(1)-$(2): cov-model-$(1)
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_STEP_TAG=cov $$(STEP) vrand_$(1)_$(2) $$(call COV_TOP_SIM,$(1)) \
	  --random-start $$(VRAND_SEED) --top rp_tb_top --module test_top --testcase $(2) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(COV_DIR)/vrand_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

COV_VRAND := $(addprefix cov-vrand-w32_layout-,$(RAND_CASES))

.PHONY: $(COV_VRAND)

$(foreach case,$(RAND_CASES),$(eval $(call COV_VRAND_RULE,w32_layout,$(case))))

# The units below take the RAM macro models in their coverage run, which then serves as their
# macro-model run as well: the wrappers map to the macros as in the simulator's run, and every
# other line of the unit is the same. Their plain coverage runs and the simulator's macro-model
# runs move to the extended set.
COV_MACRO_UNITS := test-bconv-w64_layout test-bconv-w32_layout test-dma

# W32 layout: every CI case of the build. W64 layout: a few cases that reach what only that
# build has (rescale, the 64-bit lanes and conversion columns), because a Verilator run of the
# top level takes over twice the simulator's CPU time.
# The random-start cases of the simulator keep their runs; the coverage model runs its own seed of each
# (COV_VRAND above).
COV_TOP_W32   := $(filter-out test-rand-%,$(call COV_CI_OF,w32_layout))
COV_TOP_W64   := $(addprefix test-scale-w64_layout-,test_rescale_sweep test_scale_guard_band) \
                 test-top-w64_layout-test_one_limb_ntt_intt test-ksw-w64_layout-test_ksw_c1_coef \
                 test-err-w64_layout-test_errors_seed5_keyed

# The W64 layout coverage model did not finish compiling within the step limit on a loaded machine,
# so its runs stay on the simulator in CI and run under coverage in make coverage-w64.
COV_SWAP      := $(COV_UNITS) $(COV_TOP_W32)

# One backpressure seed of the keyed error streams, which CI adds under coverage for the AXI cover points.
COV_ADDED     := test-err-w32_layout-test_errors_seed6_keyed_backpressure
COV_RUNS       = $(addprefix cov-,$(filter-out $(COV_MACRO_UNITS),$(COV_SWAP)) \
                   $(addsuffix -macros,$(COV_MACRO_UNITS)) $(COV_ADDED)) $(COV_VRAND)

$(foreach build,$(COV_BUILDS),$(foreach target,$(call COV_TOP_OF,$(build)),\
  $(eval $(call COV_TOP_RULE,$(build),$(target)))))

# The Verilator runs of CI (test-vtop-ci) are replaced by the coverage runs on the same builds
# and move to the extended set with their own model.
# The models come first, because make -j starts targets in the order of the list and the
# coverage runs wait for them.
CI_TESTS       := cov-model-w32_layout cov-model-ntt cov-model-ntt-full $(COV_RUNS) \
                  cov-test-ntt-full-test_limb_groups $(filter-out $(COV_SWAP) test-vtop-ci \
                  $(addsuffix -macros,$(COV_MACRO_UNITS)),$(CI_TESTS))
EXTENDED_TESTS += $(COV_SWAP) test-vtop-ci $(addsuffix -macros,$(COV_MACRO_UNITS))

.PHONY: coverage-w64

# the W64 layout share, outside CI; make coverage-report then merges it with the rest
coverage-w64:
	-@$(MAKE) --no-print-directory -k $(addprefix cov-,$(COV_TOP_W64))

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------

COV_MERGED := $(COV_DIR)/merged.dat

# the coverage share of CI alone, then the report
coverage:
	-@$(MAKE) --no-print-directory -k $(COV_RUNS) cov-test-ntt-full-test_limb_groups
	@$(MAKE) --no-print-directory coverage-report

# Every coverage.dat under COV_DIR is merged; a run that wrote none has already failed its step.
coverage-report:
	@rm -f $(COV_MERGED)
	@$(STEP) coverage_merge sh -c 'files=$$(find $(COV_DIR) -name coverage.dat | sort); \
	  [ -n "$$files" ] || { echo "no coverage.dat under $(COV_DIR)"; exit 1; }; \
	  verilator_coverage --write $(COV_MERGED) $$files'
	@$(STEP) coverage_lines $(PY) dv/scripts/cov_report.py --part code --coverage $(COV_MERGED); \
	  cat build/logs/coverage_lines.log | sed '$$d'
	@$(STEP) coverage_points $(PY) dv/scripts/cov_report.py --part points --coverage $(COV_MERGED) \
	  --points $$(find $(COV_DIR) $(BUILD_DIR) -name cover_points.json | sort); \
	  cat build/logs/coverage_points.log | sed '$$d'
