-f rtl/brg_top.f
rtl/sim/ICGx1_ASAP7_75t_R.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_2048x39.sv
rtl/common/brg_fifo_checker.sv
