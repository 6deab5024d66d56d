# =============================================================================
# block_timing.tcl : brg_top timed from its routed units
# =============================================================================
# Run from the project folder with CORNER, LIBS, TECH_LEF, LEFS, BLOCK_TOP (the
# top module of the hierarchical netlist), BLOCK_FLOW (the unit layouts) and
# UNITS in the environment.

set corner $::env(CORNER)
set flow   $::env(BLOCK_FLOW)
set units  $::env(UNITS)

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_lef $::env(TECH_LEF)
foreach lef $::env(LEFS) {
  read_lef $lef
}

# top glue from synthesis, each unit as routed
read_verilog $::env(BLOCK_TOP)
foreach unit $units {
  read_verilog $flow/$unit/results/asap7/$unit/base/6_final.v
}
link_design -hier brg_top
read_sdc syn/brg_top.sdc

# Each unit's parasitics go onto its own instance. The top-level nets have
# none, so they count as ideal wires, and the clock reaches every unit's tree
# with no delay from the clk port.
set border_pins {}
set found 0
foreach cell [get_cells *] {
  set unit [get_property $cell ref_name]
  if {$unit ni $units} {
    continue
  }
  set instance [get_full_name $cell]
  read_spef -path $instance $flow/$unit/results/asap7/$unit/base/6_final.spef
  foreach pin [get_pins $instance/*] {
    if {[get_full_name $pin] ne "$instance/clk"} {
      lappend border_pins $pin
    }
  }
  incr found
}
if {$found != [llength $units]} {
  error "brg_top holds $found of the [llength $units] units"
}
set_propagated_clock [get_clocks clk]
puts [format "block %s border_pins %d" $corner [llength $border_pins]]

# Paths to and from the ports of brg_top get their own group, so that a path
# between two units is reported apart from them. Grouping moves no slack.
group_path -name top_ports -from [all_inputs]
group_path -name top_ports -to [all_outputs]

# whole block, slack in ps
foreach {kind delay} {setup max hold min} {
  set slack [expr {[sta::worst_slack_scene [sta::cmd_scene] $delay] * 1e12}]
  puts [format "block %s %s_wns %.2f" $corner $kind $slack]
}
report_checks -path_delay max -digits 1
report_checks -path_delay min -digits 1

# paths through a unit port, worst ten endpoints of each group
foreach {class group} {units clk ports top_ports} {
  foreach {kind delay} {setup max hold min} {
    set paths [find_timing_paths -through $border_pins -path_group $group \
                 -path_delay $delay -group_path_count 10 -endpoint_path_count 1 \
                 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "no $kind path of group $group crosses a unit border"
    }
    set worst [expr {[[lindex $paths 0] slack] * 1e12}]
    puts [format "block %s %s_%s_wns %.2f" $corner $class $kind $worst]
    foreach path $paths {
      puts [format "block %s %s_%s_path %.2f %s %s" $corner $class $kind \
              [expr {[$path slack] * 1e12}] \
              [get_full_name [get_property $path startpoint]] \
              [get_full_name [get_property $path endpoint]]]
    }
  }
  report_checks -through $border_pins -path_group $group -path_delay max -digits 1
  report_checks -through $border_pins -path_group $group -path_delay min -digits 1
}
