# =============================================================================
# rp_pnr_floorplan.tcl : router settings after floorplanning
# =============================================================================

# The port delays of syn/rp_clock.sdc are on a virtual clock that stands for
# the neighbouring units' registers. Its latency follows the tree's arrival at
# the registers from here to the final reports, and is kept in the database.
align_virtual_clocks -follow
