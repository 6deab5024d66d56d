rtl/common/brg_pkg.sv
rtl/common/brg_reg_pkg.sv
rtl/if/brg_single_if.sv
rtl/if/brg_beat_if.sv
rtl/common/brg_clock_gate.sv
rtl/common/brg_fifo.sv
rtl/sim/ICGx1_ASAP7_75t_R.sv
rtl/common/brg_fifo_checker.sv
rtl/sort/brg_sort.sv
rtl/sort/brg_sort_checker.sv
dv/sort_random/brg_sort_random_pkg.sv
dv/sort_random/brg_sort_random_tb.sv
