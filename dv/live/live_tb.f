+incdir+dv/live
dv/live/tb_live.sv
dv/live/tb_live_small.sv
