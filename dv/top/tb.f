+incdir+dv/top
-f rtl/brg_sim.f
dv/model/brg_model_pkg.sv
dv/top/brg_tb_if.sv
dv/top/brg_tb_pkg.sv
dv/top/brg_tb_env_pkg.sv
dv/top/brg_tb_tests_pkg.sv
dv/top/brg_axis_checker.sv
dv/top/brg_apb_checker.sv
dv/top/brg_link_order_checker.sv
dv/top/brg_drain_checker.sv
dv/top/brg_top_port_checker.sv
dv/top/brg_port_trace.sv
dv/top/brg_tb_top.sv
