dv/match/tb_match.sv
