# =============================================================================
# tools.mk : commands of the simulator, synthesis and layout tools
# =============================================================================
# Included by the Makefile. Nothing outside tools/ names these tools.

GATE_THREADS ?= 2

SIM_RUN   := $(PY) tools/rp_sim.py --sim poppy
VSIM_RUN  := $(PY) tools/rp_sim.py --sim verilator
SYNTH_RUN := tools/rp_synth.sh
PNR_RUN   := tools/rp_pnr.sh
EQ_RUN    := tools/rp_eqcheck.sh
GATE_RUN  := $(PY) tools/rp_sim.py --sim poppy --netlist --threads $(GATE_THREADS)

# elab: the synthesizer's lint refuses latches, loops, undriven and multiply driven nets
# The RAM macros are black boxes; their simulation models only declare the pins.
RAM_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_64x256 \
              fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

define ELAB_BUILD
	gatesyn lint --top rp_top_$(1) --rules chip --no-latches $(addprefix --blackbox ,$(RAM_MACROS)) \
	  -I rtl -F rtl/rp_top.f -F rtl/sim/rp_macros.f rtl/builds/rp_top_$(1).sv
endef
