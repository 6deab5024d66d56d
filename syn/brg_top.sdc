# =============================================================================
# brg_top.sdc : 360 MHz clock and port delays, ASAP7 units (ps)
# =============================================================================

set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# port budgets
set in_ports  [get_ports {rst_n adc_strobe adc_data[*] tdc_valid tdc_word[*] time_sync
                          test_cg_en psel penable pwrite paddr[*] pwdata[*] pstrb[*]
                          pprot[*] m_exp_tready s_imp_tvalid[*] s_imp_tdata[*]
                          m_lm_tready}]
set_input_delay  -clock clk -max [expr {0.40 * $clk_period}] $in_ports

# rst_n masks the stream valids combinationally, so that no beat leaves in the
# first clock of a reset. It comes from the reset synchronizer flop beside the
# block and is given a shorter budget than the other inputs.
set_input_delay  -clock clk -max [expr {0.25 * $clk_period}] [get_ports rst_n]
set_input_delay  -clock clk -min 20 $in_ports
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 20 [all_outputs]

# gate_in is asynchronous and enters through the two-flop synchronizer
set_input_delay -clock clk 0 [get_ports gate_in]
set_false_path -from [get_ports gate_in]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
