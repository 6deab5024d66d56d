# =============================================================================
# unit_signoff.tcl : routed unit timing at one corner, and wiring
# =============================================================================
# Run in openroad from the project folder with UNIT, UNIT_RESULTS, CORNER,
# TECH_LEF, LEFS and LIBS (the Liberty files of CORNER) in the environment.

set unit    $::env(UNIT)
set results $::env(UNIT_RESULTS)
set corner  $::env(CORNER)

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_lef $::env(TECH_LEF)
foreach lef $::env(LEFS) {
  read_lef $lef
}
read_def $results/6_final.def

# The written SDC names the library of the layout corner in its driving cells.
# That name is dropped, so the cell comes from this corner's library.
set sdc_in [open $results/6_final.sdc]
set constraints [read $sdc_in]
close $sdc_in
regsub -all -- {-library \S+ } $constraints {} constraints
set sdc_file build/pnr/signoff/${unit}_$corner.sdc
set sdc_out [open $sdc_file w]
puts -nonewline $sdc_out $constraints
close $sdc_out
read_sdc $sdc_file
read_spef $results/6_final.spef
set_propagated_clock [get_clocks clk]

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

# port clock latency of this corner
# The written SDC holds one latency for the virtual port clock, taken from one
# corner's tree. It is set again from this corner's tree: early is the soonest
# clock arrival at a register, late the last of the early arrivals.
set early 1e30
set late  -1e30
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min_rise]
  if {$arrival eq "" || $arrival eq "INF" || $arrival eq "-INF"} {
    continue
  }
  set early [expr {min($early, $arrival)}]
  set late  [expr {max($late, $arrival)}]
}
if {$early > $late} {
  error "no clock arrival at any register of $unit"
}
set_clock_latency -source -early $early [get_clocks clk_ports]
set_clock_latency -source -late $late [get_clocks clk_ports]
puts [format "signoff %s port_latency_early %.2f" $corner $early]
puts [format "signoff %s port_latency_late %.2f" $corner $late]

# timing, slack in ps
foreach {kind delay} {setup max hold min} {
  set slack [expr {[sta::worst_slack_scene [sta::cmd_scene] $delay] * 1e12}]
  puts [format "signoff %s %s_wns %.2f" $corner $kind $slack]
}
report_checks -path_delay max -digits 1 -format end -group_path_count 5
report_checks -path_delay min -digits 1 -format end -group_path_count 5

# reset mask of the stream valids and readys, where the unit has one
report_checks -from [get_ports rst_n] -to [all_outputs] -path_delay max -digits 1 -format end
