# =============================================================================
# formal.mk : one target per SymbiYosys proof in dv/formal
# =============================================================================

# A proof is a folder of dv/formal holding <proof>.sby, or any other .sby file
# there. A folder without one is still a target, and fails. The common folder
# holds models shared by the proofs. Each proof runs from its own folder, so
# the [files] paths of a .sby are relative to it, and builds in build/formal.
FORMAL_DIRS   := $(filter-out common,$(notdir $(patsubst %/,%,$(wildcard dv/formal/*/))))
FORMAL_FILES  := $(notdir $(basename $(wildcard dv/formal/*/*.sby)))
FORMAL_PROOFS := $(sort $(FORMAL_DIRS) $(FORMAL_FILES))
FORMAL_RUNS   := $(addprefix formal-,$(FORMAL_PROOFS))

.PHONY: formal $(FORMAL_RUNS)

# make -j runs the proofs side by side
formal: $(FORMAL_RUNS)

# A proof without an answer after FORMAL_LIMIT seconds fails.
FORMAL_LIMIT := 600

# a static pattern rule, because make looks for no pattern rule for a phony target
$(FORMAL_RUNS): formal-%:
	@RP_FORMAL_LIMIT=$(FORMAL_LIMIT) RP_STEP_LIMIT=$$(($(FORMAL_LIMIT) + 60)) $(STEP) formal_$* \
	  dv/scripts/formal_run.sh $*
