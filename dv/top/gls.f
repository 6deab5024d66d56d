+define+BRG_NETLIST
+incdir+dv/top
rtl/common/brg_pkg.sv
rtl/common/brg_reg_pkg.sv
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
-v ${FLOW_HOME}/platforms/asap7/verilog/stdcell/empty.v
-v build/gls/asap7sc7p5t_SRAM_cells.v
rtl/sim/ICGx1_ASAP7_75t_R.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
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
dv/top/brg_known_outputs_checker.sv
