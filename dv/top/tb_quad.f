+incdir+dv/top
-f rtl/brg_sim.f
dv/model/brg_model_pkg.sv
dv/top/brg_tb_if.sv
dv/top/brg_tb_pkg.sv
dv/top/brg_tb_env_pkg.sv
dv/top/brg_tb_tests_pkg.sv
dv/top/brg_tb_quad_pkg.sv
dv/top/brg_port_trace.sv
dv/top/brg_tb_quad.sv
