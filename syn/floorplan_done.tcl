# =============================================================================
# floorplan_done.tcl : restore reset timing after the floorplan repair
# =============================================================================

unset_path_exceptions -from [get_ports rst_n]

# tool hook of the layout run
if {[info exists ::env(FLOORPLAN_HOOK_TCL)]} {
  source $::env(FLOORPLAN_HOOK_TCL)
}
