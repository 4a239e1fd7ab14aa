# =============================================================================
# rp_time_resets.tcl : time the reset port once floorplanning is done
# =============================================================================

unset_path_exceptions -from [get_ports rst_ni]
