# =============================================================================
# tools.mk : commands of the simulator, synthesis and layout tools
# =============================================================================
# Included by the Makefile. Nothing outside tools/ names these tools.

SIM_RUN   := $(PY) tools/rp_sim.py --sim poppy
VSIM_RUN  := $(PY) tools/rp_sim.py --sim verilator
SYNTH_RUN := tools/rp_synth.sh

# elab: the synthesizer's lint refuses latches, loops, undriven and multiply driven nets
define ELAB_BUILD
	gatesyn lint --top rp_top_$(1) --rules chip --no-latches -I rtl -F rtl/rp_top.f rtl/builds/rp_top_$(1).sv
endef
