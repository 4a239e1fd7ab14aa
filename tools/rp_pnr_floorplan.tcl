# =============================================================================
# rp_pnr_floorplan.tcl : router settings after floorplanning
# =============================================================================

# The router's port delays of syn/rp_clock.sdc count from one register's clock
# pin, and only the virtual clock of synthesis is left without ports here. It
# is still kept at the tree's arrival at the registers, so a port delay that
# names it would follow the tree too.
align_virtual_clocks -follow
