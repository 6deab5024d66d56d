+incdir+dv/live
dv/live/tb_live.sv
