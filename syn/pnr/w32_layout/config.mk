# =============================================================================
# config.mk : layout of the W32 layout-size build
# =============================================================================
# The Makefile gives RP_TOP (the whole top or a unit wrapper), RP_NETLIST (its
# synthesized netlist) and RP_ROOT (the repository).

export PLATFORM            = asap7
export DESIGN_NAME         = $(RP_TOP)
export DESIGN_NICKNAME     = $(RP_TOP)
export SYNTH_NETLIST_FILES = $(RP_NETLIST)
export SDC_FILE            = $(RP_ROOT)/syn/rp_clock.sdc

include $(RP_ROOT)/syn/pnr/rp_layout.mk
