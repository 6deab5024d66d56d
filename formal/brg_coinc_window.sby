[tasks]
group
pair
cover

[options]
group: mode bmc
group: depth 40
pair: mode bmc
pair: depth 20
cover: mode cover
cover: depth 40

[engines]
group: smtbmc bitwuzla
pair: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top brg_coinc_window_formal brg_pkg.sv brg_formal_icg.sv brg_clock_gate.sv brg_coinc_window.sv brg_coinc_window_formal.sv
prep -top brg_coinc_window_formal
group: chformal -assert -remove n:p_* n:p_group_size %d n:p_open_count %d n:p_held_pair %d
pair: chformal -assert -remove n:p_* n:p_one_local %d n:p_pair_not_behind %d n:p_pair_then_mark %d n:p_mark_monotonic %d
group: chformal -cover -remove
pair: chformal -cover -remove
cover: chformal -assert -remove

[files]
../rtl/common/brg_pkg.sv
brg_formal_icg.sv
../rtl/common/brg_clock_gate.sv
../rtl/coinc/brg_coinc_window.sv
brg_coinc_window_formal.sv
