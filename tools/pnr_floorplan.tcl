# =============================================================================
# pnr_floorplan.tcl : laypnr hook at the end of the floorplan
# =============================================================================

# port clocks follow the unit's clock tree from here on, kept in the .odb
align_virtual_clocks -follow
