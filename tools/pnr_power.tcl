# =============================================================================
# pnr_power.tcl : laypnr power of one routed unit under two tests
# =============================================================================
# usage: laypnr -exit tools/pnr_power.tcl ; UNIT, UNIT_RESULTS, WC_LIBS and
# POWER_VCDS ("name file ...", port VCDs with scope UNIT) in the environment

set unit    $::env(UNIT)
set results $::env(UNIT_RESULTS)

foreach lib $::env(WC_LIBS) {
  read_liberty $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [get_clocks clk]
read_spef $results/6_final.spef

foreach {name vcd} $::env(POWER_VCDS) {
  report_power_profile -input_vcd $vcd -scope $unit -port_nets
  report_power
  set total [lindex [sta::design_power [sta::cmd_scene]] 3]
  puts [format "power %s %.6e" $name $total]
}
