# =============================================================================
# tests_part.mk : partitioned sets on a ring of tiles
# =============================================================================
# One simulation per case, build and ring size, test-part-<build>-<case>_t<T>,
# on the testbench rp_tb_tiles with T tiles. A case given a third field runs
# with that many cycles of delay on every link wire. Rescale is built in W64
# only, so the cases that exchange run on W64 layout alone.

# case:tiles[:delay]
PART_W64 := test_link_start:2 test_link_start:4:3 test_basis:2 test_basis:3 test_limbwise:2 \
            test_limbwise:3 test_limbwise:4:2 test_rescale:2 test_rescale:3:2 test_rescale:4 test_refused:2 \
            test_poison_one_tile:3 test_failed_broadcast_source:3 test_ecc_owner:2 test_reset_one_tile:2 \
            test_reset_one_tile:3:2 test_link_not_enabled:2 test_halt_at:3 test_one_ring_only:2 \
            test_disable_one_tile:3 test_restart_stale_ready:2 test_restart_stale_ready:3:2
PART_W32 := test_link_start:2 test_basis:2 test_basis:3 test_limbwise:2 test_limbwise:3 test_limbwise:4:2 \
            test_refused:2 test_halt_at:3

part_field = $(word $(2),$(subst :, ,$(1)))
part_name  = $(call part_field,$(1),1)_t$(call part_field,$(1),2)

# build, case, tiles, link delay
define PART_CASE_RULE
test-part-$(1)-$(2)_t$(3):
	@RP_CFG_SEL=$$(CFG_SEL_$(1)) RP_TILES=$(3) RP_LINK_DELAY=$(4) $$(STEP) part_$(1)_$(2)_t$(3) $$(SIM_RUN) --top rp_tb_tiles \
	  --module test_part --testcase $(2) -f dv/tb/rp_tb_tiles.f --param CFG_SEL=$$(CFG_SEL_$(1)) \
	  --param TILES=$(3) --param LINK_DELAY=$(4) --pythonpath dv/tests --pythonpath dv/model \
	  --build $$(BUILD_DIR)/part_$(1)_$(2)_t$(3) --tag $(1) --tag t$(3) $$(UNIT_ARGS)
endef

part_rule = $(eval $(call PART_CASE_RULE,$(1),$(call part_field,$(2),1),$(call part_field,$(2),2),$(or $(call part_field,$(2),3),0)))

$(foreach case,$(PART_W64),$(call part_rule,w64_layout,$(case)))
$(foreach case,$(PART_W32),$(call part_rule,w32_layout,$(case)))

PART_TESTS := $(foreach case,$(PART_W64),test-part-w64_layout-$(call part_name,$(case))) \
              $(foreach case,$(PART_W32),test-part-w32_layout-$(call part_name,$(case)))

.PHONY: $(PART_TESTS) test-part-w64_layout test-part-w32_layout test-part-model

test-part-w64_layout: $(foreach case,$(PART_W64),test-part-w64_layout-$(call part_name,$(case)))
	@true

test-part-w32_layout: $(foreach case,$(PART_W32),test-part-w32_layout-$(call part_name,$(case)))
	@true

# the model of partitioned sets alone (make test-model runs it with the other model checks)
test-part-model:
	@$(STEP) test_part_model $(PY) dv/scripts/pytest_count.py dv/model/test_part_model.py

# The CI share: HALT_AT with limb-wise commands on both layout builds and rescales on three tiles (W64
# layout), a rescale on three tiles with a poisoned source, a reset of one tile, a restart with a stale READY
# and a protocol error.
PART_CI := test-part-w64_layout-test_halt_at_t3 test-part-w64_layout-test_reset_one_tile_t2 \
           test-part-w64_layout-test_failed_broadcast_source_t3 test-part-w32_layout-test_halt_at_t3 \
           test-part-w64_layout-test_restart_stale_ready_t2 test-part-w64_layout-test_one_ring_only_t2

.PHONY: test-part-ci

test-part-ci: $(PART_CI)
	@true

CI_TESTS       += $(PART_CI)
EXTENDED_TESTS += $(filter-out $(PART_CI),$(PART_TESTS))
