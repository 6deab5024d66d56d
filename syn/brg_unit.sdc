# =============================================================================
# brg_unit.sdc : clock and port budgets of one unit (ps)
# =============================================================================

set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays of unit-to-unit links are given on a virtual copy of clk. The
# layout gives it the latency of this unit's clock tree, because the registers
# on the other side of every link hang on a tree of the same depth.
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty 50 [get_clocks clk_ports]

# ports of brg_top
# A unit port that is a port of brg_top carries the same name in the unit and
# keeps the budgets of brg_top.sdc, on clk at the clk port as there, so the
# unit's own layout repairs what the assembled block times at the pins. The
# one exception is the latest input arrival, which is taken on clk_ports and so
# later by this unit's tree. A path from a pin that passes through this unit
# into a link would otherwise spend the time that the next unit's budget
# already counts on for that tree.
set top_inputs [get_ports -quiet {adc_strobe adc_data[*] tdc_valid tdc_word[*]
                                  time_sync test_cg_en psel penable pwrite paddr[*]
                                  pwdata[*] pstrb[*] pprot[*] m_exp_tready
                                  s_imp_tvalid[*] s_imp_tdata[*] m_lm_tready}]
set top_outputs [get_ports -quiet {prdata[*] pready pslverr m_exp_tvalid m_exp_tdata[*]
                                   s_imp_tready[*] m_lm_tvalid m_lm_tdata[*] irq}]
if {[llength $top_inputs] > 0} {
  set_input_delay -clock clk_ports -max [expr {0.40 * $clk_period}] $top_inputs
  set_input_delay -clock clk -min 20 -add_delay $top_inputs
}
if {[llength $top_outputs] > 0} {
  set_output_delay -clock clk -max [expr {0.40 * $clk_period}] $top_outputs
  set_output_delay -clock clk -min 20 $top_outputs
}

# rst_n comes from the reset synchronizer flop beside the block and masks the
# stream valids and readys combinationally, so it has the shorter budget.
set rst_ports [get_ports -quiet rst_n]
if {[llength $rst_ports] > 0} {
  set_input_delay -clock clk_ports -max [expr {0.25 * $clk_period}] $rst_ports
  set_input_delay -clock clk -min 20 -add_delay $rst_ports
}

# gate_in is asynchronous and enters through the two-flop synchronizer
set gate_ports [get_ports -quiet gate_in]
if {[llength $gate_ports] > 0} {
  set_input_delay -clock clk 0 $gate_ports
  set_false_path -from $gate_ports
}

# unit-to-unit ports
# Every port between two units gets 35% of the period outside the unit, so a
# unit may use 65% on its side of a link and 30% on a path straight through.
# The two sides of a link add up to more than the period. These budgets are
# layout targets only, and syn/block_timing.tcl times the paths between units.
set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set link_inputs [delete_from_list $unit_inputs [concat $top_inputs $rst_ports $gate_ports]]
set link_outputs [all_outputs]
if {[llength $top_outputs] > 0} {
  set link_outputs [delete_from_list $link_outputs $top_outputs]
}
if {[llength $link_inputs] > 0} {
  set_input_delay -clock clk_ports -max [expr {0.35 * $clk_period}] $link_inputs
  set_input_delay -clock clk_ports -min 20 $link_inputs
}
if {[llength $link_outputs] > 0} {
  set_output_delay -clock clk_ports -max [expr {0.35 * $clk_period}] $link_outputs
  set_output_delay -clock clk_ports -min 20 $link_outputs
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
