dv/energy/tb_energy.sv
