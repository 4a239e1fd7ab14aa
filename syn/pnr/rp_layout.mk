# =============================================================================
# rp_layout.mk : floorplan, corners and macros of every layout
# =============================================================================

# RAM macros
RP_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_64x256 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(RP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(RP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan: a square die for the cells at RP_UTILIZATION or for the ports, whichever is larger
RP_UTILIZATION ?= 0.45
RP_FLOORPLAN   := $(shell python3 $(RP_ROOT)/syn/rp_floorplan.py $(RP_NETLIST) $(RP_UTILIZATION))

export DIE_AREA        = $(wordlist 1,4,$(RP_FLOORPLAN))
export CORE_AREA       = $(wordlist 5,8,$(RP_FLOORPLAN))
export PLACE_DENSITY  ?= 0.60
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Reset ports are timed from global placement on, once the reset tree can be buffered.
export POST_FLOORPLAN_TCL    = $(RP_ROOT)/syn/pnr/rp_time_resets.tcl
export POST_FINAL_REPORT_TCL = $(RP_ROOT)/syn/pnr/rp_corner_report.tcl
