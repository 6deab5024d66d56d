dv/tdc/tb_tdc.sv
