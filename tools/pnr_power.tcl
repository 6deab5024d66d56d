# =============================================================================
# pnr_power.tcl : laypnr power of one routed unit over test prefixes
# =============================================================================
# usage: laypnr -exit tools/pnr_power.tcl ; UNIT, UNIT_RESULTS, WC_LIBS,
# POWER_OUT and POWER_VCDS ("name file ...", port VCDs with scope UNIT) in the
# environment

set unit    $::env(UNIT)
set results $::env(UNIT_RESULTS)
set out     $::env(POWER_OUT)

foreach lib $::env(WC_LIBS) {
  read_liberty $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [get_clocks clk]
read_spef $results/6_final.spef
puts [format "period %s" [get_property [get_clocks clk] period]]

# ------------------------------------------------------------------------------
# Replay of each port file
# ------------------------------------------------------------------------------
# The profile report is written to a file and read back, because its cycle
# count and duration are needed to turn the average power into energy.
foreach {name vcd} $::env(POWER_VCDS) {
  set profile $out/${unit}_$name.profile
  set begin [clock seconds]
  report_power_profile -input_vcd $vcd -scope $unit -port_nets > $profile
  set handle [open $profile]
  set text [read $handle]
  close $handle
  puts -nonewline $text

  if {![regexp {Played (\d+) cycles of clock clk} $text -> cycles]} {
    error "$profile: no cycle count"
  }
  if {![regexp {Energy:\s+(\S+) J in (\S+) s} $text -> joules seconds]} {
    error "$profile: no energy line"
  }
  report_power
  set total [lindex [sta::design_power [sta::cmd_scene]] 3]
  puts [format "power %s %.9e %d %s %s" $name $total $cycles $seconds $joules]
  puts [format "replay of %s took %d s" $name [expr {[clock seconds] - $begin}]]

  # every instance, for the largest consumers of the idle window
  if {[string match idle_* $name] || [string match repeat_idle_* $name]} {
    set begin [clock seconds]
    report_power -instances [get_cells *] -format json -digits 6 > $out/${unit}_${name}_instances.json
    puts [format "instances of %s took %d s" $name [expr {[clock seconds] - $begin}]]
  }
}
