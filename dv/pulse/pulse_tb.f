dv/model/brg_model_pkg.sv
dv/pulse/pe_tb_pkg.sv
dv/pulse/tb_pulse.sv
