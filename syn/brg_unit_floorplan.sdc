# =============================================================================
# brg_unit_floorplan.sdc : reset exception read after brg_unit.sdc
# =============================================================================

# rst_n drives every control register of the unit and has no buffer tree until
# placement. Its paths are taken out of the floorplan's repair, which would
# otherwise size the whole netlist for an unbuffered net. syn/floorplan_done.tcl
# removes this exception before the floorplan constraints are written.
set_false_path -from [get_ports rst_n]
