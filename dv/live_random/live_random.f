rtl/common/brg_pkg.sv
rtl/common/brg_reg_pkg.sv
rtl/if/brg_merge_if.sv
rtl/if/brg_dead_if.sv
rtl/if/brg_live_if.sv
rtl/common/brg_clock_gate.sv
rtl/common/brg_fifo.sv
rtl/common/brg_ram_sp.sv
rtl/common/brg_fifo_checker.sv
rtl/sim/ICGx1_ASAP7_75t_R.sv
rtl/sim/fakeram7_2048x39.sv
rtl/live/brg_live_counts.sv
rtl/live/brg_live_randoms.sv
rtl/live/brg_live_sweep.sv
rtl/live/brg_live.sv
rtl/live/brg_live_checker.sv
rtl/live/brg_live_randoms_checker.sv
dv/live_random/brg_live_random_pkg.sv
dv/live_random/brg_live_random_tb.sv
