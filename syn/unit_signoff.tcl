# =============================================================================
# unit_signoff.tcl : routed unit timing at WC and BC, and wiring
# =============================================================================
# Run in openroad with UNIT, UNIT_RESULTS, TECH_LEF, LEFS, WC_LIBS and BC_LIBS
# in the environment.

set unit    $::env(UNIT)
set results $::env(UNIT_RESULTS)

# corners
define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}

# routed design
read_lef $::env(TECH_LEF)
foreach lef $::env(LEFS) {
  read_lef $lef
}
read_def $results/6_final.def
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signoff unrouted $unrouted"

# timing by corner, slack in ps
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  foreach {kind delay} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $delay] * 1e12}]
    puts [format "signoff %s %s_wns %.2f" $corner $kind $slack]
  }
}
report_checks -path_delay max -corner WC -digits 1 -format end -group_path_count 5
report_checks -path_delay min -corner BC -digits 1 -format end -group_path_count 5

# reset mask of the stream valids and readys, where the unit has one
report_checks -from [get_ports rst_n] -to [all_outputs] -path_delay max -corner WC \
  -digits 1 -format end
