[tasks]
walk
cover

[options]
walk: mode bmc
walk: depth 22
cover: mode cover
cover: depth 22

[engines]
walk: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top brg_match_walk_formal brg_pkg.sv brg_formal_icg.sv brg_clock_gate.sv brg_ram_sp.sv brg_match_walk.sv brg_match_walk_formal.sv
prep -top brg_match_walk_formal
walk: chformal -cover -remove
cover: chformal -assert -remove

[files]
../rtl/common/brg_pkg.sv
brg_formal_icg.sv
../rtl/common/brg_clock_gate.sv
../rtl/common/brg_ram_sp.sv
../rtl/match/brg_match_walk.sv
brg_match_walk_formal.sv
