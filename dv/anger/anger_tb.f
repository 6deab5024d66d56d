dv/anger/tb_anger.sv
