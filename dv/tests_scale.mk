# =============================================================================
# tests_scale.mk : basis conversion and scaling test targets
# =============================================================================

SCALE_CASES  := $(shell sed -n 's/^async def \(test_[a-z0-9_]*\).*/\1/p' dv/tests/test_scale.py)
SCALE_TESTS  := $(foreach build,$(TOP_BUILDS),$(addprefix test-scale-$(build)-,$(SCALE_CASES)))

# exactness configurations of the testbench, full prime lists at N = 2^10
CFG_SEL_w64_exact := 4
CFG_SEL_w32_exact := 5
EXACT_BUILDS      := w64_exact w32_exact
EXACT_SETS        := 12 13 14 15 16
EXACT_COEFS       ?= 100000
EXACT_CI_COEFS    := 3072
EXACT_DIR          = $(BUILD_DIR)/exact

.PHONY: $(SCALE_TESTS) test-exact test-exact-ci

define SCALE_CASE_RULE
test-scale-$(1)-$(2):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) $$(STEP) scale_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top --module test_scale \
	  --testcase $(2) -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/scale_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(TOP_BUILDS),$(foreach case,$(SCALE_CASES),$(eval $(call SCALE_CASE_RULE,$(build),$(case)))))

test-scale-%: $(addprefix test-scale-%-,$(SCALE_CASES))
	@true

# -----------------------------------------------------------------------------
# Exactness over the Table 1 parameter sets
# -----------------------------------------------------------------------------
# One simulation per build and set; each writes its counts, and the summary reads them all.

# build, table log2 N, coefficients per command, name
define EXACT_RULE
test-exact-$(4)-$(1)-$(2):
	@mkdir -p $$(EXACT_DIR)
	@rm -f $$(EXACT_DIR)/$(4)_$(1)_$(2).json
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_EXACT_SET=$(2) RP_EXACT_COEFS=$(3) \
	  RP_EXACT_OUT=$$(abspath $$(EXACT_DIR))/$(4)_$(1)_$(2).json \
	  $$(STEP) $(4)_$(1)_$(2) $$(SIM_RUN) --top rp_tb_top --module test_exact --testcase test_exactness \
	  -f dv/tb/rp_tb.f --param CFG_SEL=$$(CFG_SEL_$(1)) --pythonpath dv/tests --pythonpath dv/model \
	  --build $$(BUILD_DIR)/$(4)_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(EXACT_BUILDS),$(foreach set,$(EXACT_SETS),\
  $(eval $(call EXACT_RULE,$(build),$(set),$$(EXACT_COEFS),exact))))
$(foreach build,$(EXACT_BUILDS),$(eval $(call EXACT_RULE,$(build),12,$(EXACT_CI_COEFS),exact_ci)))

EXACT_RUNS    := $(foreach build,$(EXACT_BUILDS),$(addprefix test-exact-exact-$(build)-,$(EXACT_SETS)))
EXACT_CI_RUNS := $(addsuffix -12,$(addprefix test-exact-exact_ci-,$(EXACT_BUILDS)))

.PHONY: $(EXACT_RUNS) $(EXACT_CI_RUNS)

test-exact:
	-@$(MAKE) --no-print-directory -k $(EXACT_RUNS)
	@$(STEP) exact_summary $(PY) dv/scripts/exact_summary.py --coefficients $(EXACT_COEFS) --known $(KNOWN) \
	  $(foreach build,$(EXACT_BUILDS),$(foreach set,$(EXACT_SETS),$(EXACT_DIR)/exact_$(build)_$(set).json)); \
	  status=$$?; cat build/logs/exact_summary.log; exit $$status

test-exact-ci:
	-@$(MAKE) --no-print-directory -k $(EXACT_CI_RUNS)
	@$(STEP) exact_ci_summary $(PY) dv/scripts/exact_summary.py --coefficients $(EXACT_CI_COEFS) --known $(KNOWN) \
	  $(foreach build,$(EXACT_BUILDS),$(EXACT_DIR)/exact_ci_$(build)_12.json); \
	  status=$$?; cat build/logs/exact_ci_summary.log; exit $$status

# -----------------------------------------------------------------------------
# Exactness of the conversion path
# -----------------------------------------------------------------------------
# rp_scale, rp_bconv, the lane queue, rp_ew and the lanes of the exactness configurations, with
# a scratchpad model behind their request ports and the micro-operations of each scaling command
# sent by the testbench. It carries the bulk of the count. The top-level runs above keep a share
# of every set.

EXACT_PATH_SIM   ?= $(SIM_RUN)
EXACT_PATH_CI    := 2048
EXACT_PATH_JOBS  ?= 1
EXACT_PATH_FILES := -f $(RTL_DIR)/rp_scale.f -f $(RTL_DIR)/rp_bconv.f -f $(RTL_DIR)/rp_lane.f \
                    --source dv/unit/exact/tb_exact.sv

# build, table log2 N, coefficients per command, name
# EXACT_PATH_PART names a further run of the same set, with its own result file; it goes with
# RP_EXACT_SEED, so that its random inputs differ, and RP_EXACT_KINDS, the commands it runs.
EXACT_PATH_PART ?=

define EXACT_PATH_RULE
test-exact-$(4)-$(1)-$(2):
	@mkdir -p $$(EXACT_DIR)
	@rm -f $$(EXACT_DIR)/$(4)_$(1)_$(2)$$(EXACT_PATH_PART).json
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_EXACT_SET=$(2) RP_EXACT_COEFS=$(3) \
	  RP_EXACT_OUT=$$(abspath $$(EXACT_DIR))/$(4)_$(1)_$(2)$$(EXACT_PATH_PART).json \
	  $$(STEP) $(4)_$(1)_$(2)$$(EXACT_PATH_PART) $$(EXACT_PATH_SIM) --top tb_exact --module test_exact_path \
	  --testcase test_exact_path $$(EXACT_PATH_FILES) --param CFG_SEL=$$(CFG_SEL_$(1)) \
	  --pythonpath dv/unit/exact --pythonpath dv/model --build $$(BUILD_DIR)/$(4)_$(1)_$(2)$$(EXACT_PATH_PART) \
	  --tag $(1) $$(UNIT_ARGS)
endef

# the same runs under Verilator, from one compiled model per configuration
define VEXACT_PATH_MODEL_RULE
vexact-path-model-$(1):
	@$$(STEP) vexact_path_model_$(1) $$(VSIM_RUN) --build-only --top tb_exact --module test_exact_path \
	  $$(EXACT_PATH_FILES) --param CFG_SEL=$$(CFG_SEL_$(1)) --build $$(BUILD_DIR)/vexact_path_$(1)/model \
	  --jobs $$(EXACT_PATH_JOBS)
endef

define VEXACT_PATH_RULE
test-exact-$(4)-$(1)-$(2): vexact-path-model-$(1)
	@mkdir -p $$(EXACT_DIR)
	@rm -f $$(EXACT_DIR)/$(4)_$(1)_$(2).json
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_EXACT_SET=$(2) RP_EXACT_COEFS=$(3) \
	  RP_EXACT_OUT=$$(abspath $$(EXACT_DIR))/$(4)_$(1)_$(2).json \
	  $$(STEP) $(4)_$(1)_$(2) $$(VSIM_RUN) --prebuilt --model $$(BUILD_DIR)/vexact_path_$(1)/model \
	  --top tb_exact --module test_exact_path --testcase test_exact_path --pythonpath dv/unit/exact \
	  --pythonpath dv/model --build $$(BUILD_DIR)/$(4)_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(EXACT_BUILDS),$(foreach set,$(EXACT_SETS),\
  $(eval $(call EXACT_PATH_RULE,$(build),$(set),$$(EXACT_COEFS),path))))
$(foreach build,$(EXACT_BUILDS),$(eval $(call EXACT_PATH_RULE,$(build),12,$(EXACT_PATH_CI),path_ci)))
$(foreach build,$(EXACT_BUILDS),$(eval $(call VEXACT_PATH_MODEL_RULE,$(build))))
$(foreach build,$(EXACT_BUILDS),$(foreach set,$(EXACT_SETS),\
  $(eval $(call VEXACT_PATH_RULE,$(build),$(set),$$(EXACT_COEFS),vpath))))
$(foreach build,$(EXACT_BUILDS),$(eval $(call VEXACT_PATH_RULE,$(build),12,$(EXACT_PATH_CI),vpath_ci)))

# smallest sets first, so that a run cut short by its time still completes the sets it reached
EXACT_PATH_RUNS    := $(foreach set,$(EXACT_SETS),$(addsuffix -$(set),$(addprefix test-exact-path-,$(EXACT_BUILDS))))
EXACT_PATH_CI_RUNS := $(addsuffix -12,$(addprefix test-exact-path_ci-,$(EXACT_BUILDS)))
VEXACT_PATH_RUNS   := $(foreach build,$(EXACT_BUILDS),$(addprefix test-exact-vpath-$(build)-,$(EXACT_SETS)))
VEXACT_PATH_MODELS := $(addprefix vexact-path-model-,$(EXACT_BUILDS))

.PHONY: $(EXACT_PATH_RUNS) $(EXACT_PATH_CI_RUNS) $(VEXACT_PATH_RUNS) $(VEXACT_PATH_MODELS) test-exact-full \
        test-exact-full-summary test-exact-path-ci

# The full count, outside CI: every set of both builds through the conversion path, at most
# EXACT_PATH_JOBS simulations at a time. Each run lasts until its count or its step limit
# (RP_STEP_LIMIT, seconds per run), and a stopped run keeps the counts of the polynomials it
# checked. test-exact-full-summary reads the results as they stand.
test-exact-full:
	-@RP_STEP_LIMIT=$${RP_STEP_LIMIT:-86400} $(MAKE) --no-print-directory -k -j$(EXACT_PATH_JOBS) $(EXACT_PATH_RUNS)
	@$(MAKE) --no-print-directory test-exact-full-summary

test-exact-full-summary:
	@$(STEP) exact_full_summary $(PY) dv/scripts/exact_summary.py --coefficients $(EXACT_COEFS) --known $(KNOWN) \
	  $(foreach build,$(EXACT_BUILDS),$(foreach set,$(EXACT_SETS),$(EXACT_DIR)/path_$(build)_$(set).json)) \
	  $(wildcard $(EXACT_DIR)/path_*_exact_*_*.json); \
	  status=$$?; cat build/logs/exact_full_summary.log; exit $$status

test-exact-path-ci:
	-@$(MAKE) --no-print-directory -k $(EXACT_PATH_CI_RUNS)
	@$(STEP) exact_path_ci_summary $(PY) dv/scripts/exact_summary.py --coefficients $(EXACT_PATH_CI) \
	  --known $(KNOWN) $(foreach build,$(EXACT_BUILDS),$(EXACT_DIR)/path_ci_$(build)_12.json); \
	  status=$$?; cat build/logs/exact_path_ci_summary.log; exit $$status

# -----------------------------------------------------------------------------
# Exactness count from files
# -----------------------------------------------------------------------------
# The same path in dv/unit/exact/tb_exact_file.sv, compiled by Verilator into one program per
# configuration. dv/scripts/exact_gen.py writes the tables, programs and sources of a set into its
# folder, the program runs one command at a time from them and writes every output coefficient, and
# dv/scripts/exact_check.py checks them against CRT reconstruction and round(). The int forms run on
# the set with its P primes taken as A, from basis_a.hex, and are checked against their formula and
# their bounds. One target per set (test-exact-count-BUILD-SET) lets make -j run the sets side by side.

COUNT_DIR      = $(BUILD_DIR)/exact_count
COUNT_COEFS   ?= 100000
COUNT_CI      := 3072
COUNT_SEED    ?= 1
COUNT_STALL   ?= 10
COUNT_JOBS    ?= 1
COUNT_WALL    ?= 14400
COUNT_CC_JOBS ?= 1
COUNT_OPT     ?= OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2
COUNT_CI_OPT  ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COUNT_KINDS_w64_exact := modup moddown tqscale rescale modup_int tqscale_int rescale_2 rescale_d
COUNT_KINDS_w32_exact := modup moddown tqscale modup_int tqscale_int
COUNT_TB       := dv/unit/exact/tb_exact.sv dv/unit/exact/tb_exact_file.sv
COUNT_SRCS      = $(addprefix $(RTL_DIR)/,$(shell cat $(addprefix $(RTL_DIR)/,rp_scale.f rp_bconv.f rp_lane.f) \
                    | grep '\.sv$$' | awk '!seen[$$0]++'))
COUNT_VFLAGS   := --binary --timing -O3 --x-assign unique --x-initial unique --assert --timescale 1ns/1ps \
                  -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-TIMESCALEMOD

# One program per configuration, rebuilt when a source changes. The CI share compiles its own at
# C++ -O1, which takes about 115 s against 145 s at -O2 and runs its few thousand cycles as fast.
define COUNT_MODEL_RULE
$$(COUNT_DIR)/$(1)_%/Vtb_exact_file: $$(COUNT_TB) $$(wildcard $$(RTL_DIR)/*.sv $$(RTL_DIR)/*.svh $$(RTL_DIR)/*.f)
	@mkdir -p $$(@D)
	@rm -f $$@
	@$$(STEP) exact_count_$(1)_$$* verilator $$(COUNT_VFLAGS) -I$$(RTL_DIR) -GCFG_SEL=$$(CFG_SEL_$$*) \
	  --top-module tb_exact_file --Mdir $$(@D)/obj -o ../Vtb_exact_file --build-jobs $$(COUNT_CC_JOBS) \
	  -MAKEFLAGS "$(2)" $$(COUNT_SRCS) $$(COUNT_TB)
endef

$(eval $(call COUNT_MODEL_RULE,model,$$(COUNT_OPT)))
$(eval $(call COUNT_MODEL_RULE,model_ci,$$(COUNT_CI_OPT)))

# build, set, coefficients per command, name, program folder
# Each command runs in a target of its own, so that make -j spreads the commands of the large sets
# over the cores. A run records its start, end, exit status and the load average in COMMAND.time,
# and the check fails on a missing or failed run. A composite rescale that the set's level rules out
# gets COMMAND.skip from the generator instead of a program, and the check lists it as not run.
define COUNT_RULE
$(4)-gen-$(1)-$(2):
	@mkdir -p $$(COUNT_DIR)/$(subst -,_,$(4))_$(1)_$(2)
	@$$(STEP) $(4)_gen_$(1)_$(2) $$(PY) dv/scripts/exact_gen.py --build $(1) --set $(2) --coefficients $(3) \
	  --seed $$(COUNT_SEED) --out $$(COUNT_DIR)/$(subst -,_,$(4))_$(1)_$(2)

$(addprefix $(4)-run-$(1)-$(2)-,$(COUNT_KINDS_$(1))): $(4)-run-$(1)-$(2)-%: $(4)-gen-$(1)-$(2) \
  $$(COUNT_DIR)/$(5)_$(1)/Vtb_exact_file
	-@cd $$(COUNT_DIR)/$(subst -,_,$(4))_$(1)_$(2) && rm -f $$*.out $$*.time $$*.log \
	  && if [ -e $$*.skip ]; then exit 0; fi \
	  && start=$$$$(date +%s.%N) && load=$$$$(cut -d' ' -f1-3 /proc/loadavg) \
	  && timeout $$(COUNT_WALL) ../$(5)_$(1)/Vtb_exact_file +dir=. +kind=$$* +seed=$$(COUNT_SEED) \
	  +basis=$$(if $$(filter %_int,$$*),basis_a.hex,basis.hex) +stall=$$(COUNT_STALL) > $$*.log 2>&1; \
	  status=$$$$?; \
	  echo "$$$$start $$$$(date +%s.%N) $$$$status $$$$load $$$$(cut -d' ' -f1-3 /proc/loadavg)" > $$*.time

test-$(4)-$(1)-$(2): $(addprefix $(4)-run-$(1)-$(2)-,$(COUNT_KINDS_$(1)))
	@$$(STEP) $(4)_$(1)_$(2) $$(PY) dv/scripts/exact_check.py --dir $$(COUNT_DIR)/$(subst -,_,$(4))_$(1)_$(2) \
	  --target $(3) --make-target test-$(4)-$(1)-$(2) --kinds "$(COUNT_KINDS_$(1))" \
	  --out $$(COUNT_DIR)/$(subst -,_,$(4))_$(1)_$(2).json

.PHONY: $(4)-gen-$(1)-$(2) $(addprefix $(4)-run-$(1)-$(2)-,$(COUNT_KINDS_$(1))) test-$(4)-$(1)-$(2)
endef

$(foreach build,$(EXACT_BUILDS),$(foreach set,$(EXACT_SETS),\
  $(eval $(call COUNT_RULE,$(build),$(set),$$(COUNT_COEFS),exact-count,model))))
$(eval $(call COUNT_RULE,w64_exact,12,$(COUNT_CI),exact-count-ci,model_ci))

# largest sets first, so that make -j starts the longest runs first
COUNT_RUNS := $(foreach set,16 15 14 13 12,\
                $(addsuffix -$(set),$(addprefix test-exact-count-,$(EXACT_BUILDS))))

.PHONY: test-exact-count test-exact-count-ci test-exact-count-summary

test-exact-count:
	-@$(MAKE) --no-print-directory -k -j$(COUNT_JOBS) $(COUNT_RUNS)
	@$(MAKE) --no-print-directory test-exact-count-summary

test-exact-count-ci: test-exact-count-ci-w64_exact-12

test-exact-count-summary:
	@$(STEP) exact_count_summary $(PY) dv/scripts/exact_table.py --coefficients $(COUNT_COEFS) \
	  $(foreach build,$(EXACT_BUILDS),$(foreach set,$(EXACT_SETS),$(COUNT_DIR)/exact_count_$(build)_$(set).json)); \
	  status=$$?; cat build/logs/exact_count_summary.log; exit $$status

# The harness must be able to fail: a copy of rtl/ with the rounding half of the quotient estimate
# moved to one quarter runs the CI share, and the target passes only when the check reports wrong
# coefficients outside the guard band. The copy is never part of the product.
COUNT_MUTANT_DIR  = $(BUILD_DIR)/exact_count_mutant
COUNT_MUTANT_FILE := rp_bconv_col.sv
COUNT_MUTANT_OLD  := EST_W'(64'h8000_0000_0000_0000)
COUNT_MUTANT_NEW  := EST_W'(64'h4000_0000_0000_0000)

.PHONY: test-exact-count-mutant

test-exact-count-mutant:
	@rm -rf $(COUNT_MUTANT_DIR) && mkdir -p $(COUNT_MUTANT_DIR) && cp -r $(RTL_DIR) $(COUNT_MUTANT_DIR)/rtl
	@sed -i "s/$(COUNT_MUTANT_OLD)/$(COUNT_MUTANT_NEW)/" $(COUNT_MUTANT_DIR)/rtl/$(COUNT_MUTANT_FILE)
	@test "$$(diff $(RTL_DIR)/$(COUNT_MUTANT_FILE) $(COUNT_MUTANT_DIR)/rtl/$(COUNT_MUTANT_FILE) | grep -c '^>')" = 1
	-@$(MAKE) --no-print-directory test-exact-count-ci-w64_exact-12 RTL_DIR=$(COUNT_MUTANT_DIR)/rtl \
	  BUILD_DIR=$(COUNT_MUTANT_DIR)/build RP_STEP_TAG=mutant
	@$(STEP) exact_count_mutant $(PY) dv/scripts/exact_table.py --coefficients $(COUNT_CI) --expect-wrong \
	  $(COUNT_MUTANT_DIR)/build/exact_count/exact_count_ci_w64_exact_12.json; \
	  status=$$?; cat build/logs/exact_count_mutant.log; exit $$status

# -----------------------------------------------------------------------------
# Exactness under Verilator, one compiled model per exactness configuration
# -----------------------------------------------------------------------------
# The same test module, sets and environment as test-exact, on the model that
# vexact-model-BUILD compiles. The simulator runs a layout-size top at a few hundred
# cycles per second, too slow for 10^5 coefficients per set and command; these
# targets are the ones that measure the full figure.

VEXACT_JOBS   ?= 4
VEXACT_MODELS := $(addprefix vexact-model-,$(EXACT_BUILDS))

.PHONY: $(VEXACT_MODELS) test-vexact test-vexact-ci

define VEXACT_MODEL_RULE
vexact-model-$(1):
	@$$(STEP) vexact_model_$(1) $$(VSIM_RUN) --build-only --top rp_tb_top --module test_exact -f dv/tb/rp_tb.f \
	  --param CFG_SEL=$$(CFG_SEL_$(1)) --build $$(BUILD_DIR)/vexact_$(1)/model --jobs $$(VEXACT_JOBS)
endef

# build, table log2 N, coefficients per command, name
define VEXACT_RULE
test-vexact-$(4)-$(1)-$(2): vexact-model-$(1)
	@mkdir -p $$(EXACT_DIR)
	@rm -f $$(EXACT_DIR)/v$(4)_$(1)_$(2).json
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_EXACT_SET=$(2) RP_EXACT_COEFS=$(3) \
	  RP_EXACT_OUT=$$(abspath $$(EXACT_DIR))/v$(4)_$(1)_$(2).json \
	  $$(STEP) v$(4)_$(1)_$(2) $$(VSIM_RUN) --prebuilt --model $$(BUILD_DIR)/vexact_$(1)/model \
	  --top rp_tb_top --module test_exact --testcase test_exactness --pythonpath dv/tests \
	  --pythonpath dv/model --build $$(BUILD_DIR)/v$(4)_$(1)_$(2) --tag $(1) $$(UNIT_ARGS)
endef

$(foreach build,$(EXACT_BUILDS),$(eval $(call VEXACT_MODEL_RULE,$(build))))
$(foreach build,$(EXACT_BUILDS),$(foreach set,$(EXACT_SETS),\
  $(eval $(call VEXACT_RULE,$(build),$(set),$$(EXACT_COEFS),exact))))
$(foreach build,$(EXACT_BUILDS),$(eval $(call VEXACT_RULE,$(build),12,$(EXACT_CI_COEFS),exact_ci)))

VEXACT_RUNS    := $(foreach build,$(EXACT_BUILDS),$(addprefix test-vexact-exact-$(build)-,$(EXACT_SETS)))
VEXACT_CI_RUNS := $(addsuffix -12,$(addprefix test-vexact-exact_ci-,$(EXACT_BUILDS)))

.PHONY: $(VEXACT_RUNS) $(VEXACT_CI_RUNS)

# Each model is compiled once before the runs start, so parallel runs (make -j4) share it.
test-vexact:
	@$(MAKE) --no-print-directory $(VEXACT_MODELS)
	-@$(MAKE) --no-print-directory -k $(VEXACT_RUNS)
	@$(STEP) vexact_summary $(PY) dv/scripts/exact_summary.py --coefficients $(EXACT_COEFS) --known $(KNOWN) \
	  $(foreach build,$(EXACT_BUILDS),$(foreach set,$(EXACT_SETS),$(EXACT_DIR)/vexact_$(build)_$(set).json)); \
	  status=$$?; cat build/logs/vexact_summary.log; exit $$status

test-vexact-ci:
	@$(MAKE) --no-print-directory $(VEXACT_MODELS)
	-@$(MAKE) --no-print-directory -k $(VEXACT_CI_RUNS)
	@$(STEP) vexact_ci_summary $(PY) dv/scripts/exact_summary.py --coefficients $(EXACT_CI_COEFS) --known $(KNOWN) \
	  $(foreach build,$(EXACT_BUILDS),$(EXACT_DIR)/vexact_ci_$(build)_12.json); \
	  status=$$?; cat build/logs/vexact_ci_summary.log; exit $$status

# -----------------------------------------------------------------------------
# Verilator profiles
# -----------------------------------------------------------------------------
# A model built for gprof runs the exactness test on the N = 2^12 set with one command per
# scaling command, and gprof lists its functions by self time in build/prof_BUILD.txt.

PROF_BUILDS := w64_exact w32_exact w64_layout
PROF_JOBS   ?= 2
PROF_COEFS  ?= 1024

.PHONY: $(addprefix prof-model-,$(PROF_BUILDS)) $(addprefix prof-,$(PROF_BUILDS))

$(addprefix prof-model-,$(PROF_BUILDS)): prof-model-%:
	@$(STEP) prof_model_$* $(VSIM_RUN) --profile --build-only --top rp_tb_top --module test_exact \
	  -f dv/tb/rp_tb.f --param CFG_SEL=$(CFG_SEL_$*) --build $(BUILD_DIR)/prof_$*/model --jobs $(PROF_JOBS)

$(addprefix prof-,$(PROF_BUILDS)): prof-%: prof-model-%
	@RP_CFG_SEL=$(CFG_SEL_$*) RP_EXACT_SET=12 RP_EXACT_COEFS=$(PROF_COEFS) \
	  RP_EXACT_OUT=$(abspath $(BUILD_DIR))/prof_$*/counts.json \
	  $(STEP) prof_run_$* $(VSIM_RUN) --prebuilt --model $(BUILD_DIR)/prof_$*/model --top rp_tb_top \
	  --module test_exact --testcase test_exactness --pythonpath dv/tests --pythonpath dv/model \
	  --build $(BUILD_DIR)/prof_$*/run --tag $* $(UNIT_ARGS)
	@$(STEP) prof_report_$* sh -c 'gprof -b -p $(BUILD_DIR)/prof_$*/model/rp_tb_top \
	  $(BUILD_DIR)/prof_$*/run/gmon.out > $(BUILD_DIR)/prof_$*.txt && grep -q "^Flat profile" $(BUILD_DIR)/prof_$*.txt \
	  && head -30 $(BUILD_DIR)/prof_$*.txt'

# -----------------------------------------------------------------------------
# Conversion front end and constant stores
# -----------------------------------------------------------------------------

SCALE_UNIT_BUILDS := w64_layout w32_layout w64
SCALE_UNIT_TESTS  := $(addprefix test-scale-unit-,$(SCALE_UNIT_BUILDS))

.PHONY: test-scale-unit test-scale-unit-macros $(SCALE_UNIT_TESTS)

test-scale-unit: $(SCALE_UNIT_TESTS)
	@true

test-scale-unit-macros:
	@$(MACRO_TAG) $(MAKE) --no-print-directory test-scale-unit BUILD_DIR=$(BUILD_DIR)/macros \
	  UNIT_ARGS="$(UNIT_ARGS) $(MACRO_ARGS)"

$(SCALE_UNIT_TESTS): test-scale-unit-%:
	@$(STEP) test_scale_unit_$* $(SIM_RUN) --top tb_scale --module test_scale_unit -f $(RTL_DIR)/rp_scale.f \
	  --param CFG_SEL=$(CFG_SEL_$*) --source dv/unit/scale/tb_scale.sv --pythonpath dv/unit/scale \
	  --build $(BUILD_DIR)/scale_unit_$* $(UNIT_ARGS)

# -----------------------------------------------------------------------------
# Basis conversion array, one simulation per configuration
# -----------------------------------------------------------------------------

BCONV_CFGS  := w64_layout w32_layout w64 w32
BCONV_TESTS := $(addprefix test-bconv-,$(BCONV_CFGS))

.PHONY: test-bconv perf-bconv-w64 perf-bconv-w32 $(BCONV_TESTS)

# CI runs the layout builds; the full-size builds give their cycles per pass through perf-bconv
test-bconv: test-bconv-w64_layout test-bconv-w32_layout


$(BCONV_TESTS): test-bconv-%:
	@$(STEP) test_bconv_$* $(SIM_RUN) --top tb_bconv --module test_bconv -f $(RTL_DIR)/rp_bconv.f \
	  --source dv/unit/bconv/tb_bconv.sv --source dv/unit/bconv/bconv_trace.sv --param CFG_SEL=$(CFG_SEL_$*) \
	  --pythonpath dv/unit/bconv \
	  --pythonpath dv/model --build $(BUILD_DIR)/bconv_$* --tag $* $(BCONV_ARGS) $(UNIT_ARGS)

# the full-size array simulates at a few cycles per second on a shared machine, and the passes run
# alone and then back to back, so the run gets a longer step limit
perf-bconv-w64 perf-bconv-w32: perf-bconv-%:
	@RP_STEP_LIMIT=7200 $(MAKE) --no-print-directory test-bconv-$* BCONV_ARGS="--testcase test_cycles_per_pass"

# the inner-product cases alone, which reach the inner-product reads within a minute (mutants)
BCONV_IP_TESTS := $(addprefix test-bconv-ip-,$(BCONV_CFGS))

.PHONY: $(BCONV_IP_TESTS)

$(BCONV_IP_TESTS): test-bconv-ip-%:
	@RP_STEP_TAG=ip $(MAKE) --no-print-directory test-bconv-$* BUILD_DIR=$(BUILD_DIR)/ip \
	  BCONV_ARGS="--testcase .test_ip_"

# -----------------------------------------------------------------------------
# RAM macro models of the conversion units
# -----------------------------------------------------------------------------

SCALE_MACRO_TESTS := test-scale-unit-w64_layout-macros test-scale-unit-w32_layout-macros \
                     test-bconv-w64_layout-macros test-bconv-w32_layout-macros

.PHONY: $(SCALE_MACRO_TESTS)

$(SCALE_MACRO_TESTS): %-macros:
	@$(MACRO_TAG) $(MAKE) --no-print-directory $* BUILD_DIR=$(BUILD_DIR)/macros \
	  UNIT_ARGS="$(UNIT_ARGS) $(MACRO_ARGS)"

# -----------------------------------------------------------------------------
# CI and extended sets
# -----------------------------------------------------------------------------
# The four sweeps and the checks run in CI on W32 layout under coverage, and rescale, which
# W32 refuses, also on W64 layout. Every other scaling case runs on W64 layout, and the rest
# of both builds runs in make test-full with the full-size unit runs and the macro models. The full exactness measurement (make test-exact,
# make test-vexact, make test-exact-full, make test-exact-count) is a measurement of its own and
# runs in neither set. CI keeps its share through test-exact-ci at the top level and
# test-exact-count-ci on the conversion path; the slower cocotb share of the path
# (test-exact-path-ci) and the mutant of the count run in make test-full.

SCALE_W32_CI := test_modup_sweep test_moddown_sweep test_rescale_sweep test_tqscale_sweep test_scale_checks
SCALE_CI     := $(addprefix test-scale-w64_layout-,$(filter-out $(SCALE_W32_CI),$(SCALE_CASES)) \
                  test_rescale_sweep) \
                $(addprefix test-scale-w32_layout-,$(SCALE_W32_CI))

CI_TESTS       += $(SCALE_CI) test-exact-ci test-exact-count-ci test-bconv-w64_layout test-bconv-w32_layout \
                  test-scale-unit-w64_layout test-scale-unit-w32_layout $(filter test-bconv-%,$(SCALE_MACRO_TESTS))
EXTENDED_TESTS += $(filter-out $(SCALE_CI),$(SCALE_TESTS)) test-scale-unit-w64 test-bconv-w64 \
                  $(filter test-scale-unit-%,$(SCALE_MACRO_TESTS)) \
                  test-bconv-w32 test-exact-path-ci test-exact-count-mutant
