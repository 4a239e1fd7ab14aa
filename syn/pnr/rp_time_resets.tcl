# =============================================================================
# rp_time_resets.tcl : time the reset port once floorplanning is done
# =============================================================================

unset_path_exceptions -from [get_ports rst_ni]

# settings of the router, where its runner gives them
if { [info exists ::env(RP_ROUTER_FLOORPLAN_TCL)] } {
  source $::env(RP_ROUTER_FLOORPLAN_TCL)
}
