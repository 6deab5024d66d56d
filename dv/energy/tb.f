rtl/common/brg_pkg.sv
rtl/common/brg_fifo.sv
rtl/common/brg_clock_gate.sv
rtl/common/brg_ram_sp.sv
rtl/sim/ICGx1_ASAP7_75t_R.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
rtl/common/brg_fifo_checker.sv
rtl/energy/brg_energy_hist.sv
rtl/energy/brg_energy_hist_checker.sv
dv/energy/brg_energy_hist_tb.sv
