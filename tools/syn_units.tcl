# =============================================================================
# syn_units.tcl : hierarchical gatesyn run keeping the unit borders
# =============================================================================
# usage: gatesyn tools/syn_units.tcl OUT_DIR LIB...

set out_dir [lindex $argv 0]
set libs    [lrange $argv 1 end]
set units {brg_adc_ingest brg_pulse_eng brg_anger brg_energy brg_tdc brg_match
           brg_sort brg_xchg brg_coinc brg_lm brg_csr brg_live}

file mkdir $out_dir
set_thread_count 8

foreach lib $libs {
  read_liberty $lib
}

set file_list [open rtl/brg_top.f]
set sources {}
foreach line [split [read $file_list] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $file_list

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}
read_rtl -top brg_top {*}$sources
set_keep_hierarchy -ports {*}$units
set_design_rules -same_polarity
link_design brg_top
read_sdc syn/brg_top.sdc

synthesize -stages $out_dir/stages
write_netlist $out_dir/brg_top.v
stat
report_wns
