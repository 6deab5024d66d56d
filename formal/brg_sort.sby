[tasks]
order
once
join
cover

[options]
order: mode bmc
order: depth 11
once: mode bmc
once: depth 10
join: mode prove
join: depth 4
cover: mode cover
cover: depth 12

[engines]
order: abc bmc3
once: smtbmc bitwuzla
join: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top brg_sort_formal brg_pkg.sv brg_single_if.sv brg_beat_if.sv brg_formal_icg.sv brg_clock_gate.sv brg_sort.sv brg_sort_formal.sv
prep -top brg_sort_formal
order: chformal -assert -remove n:p_* n:p_monotonic %d n:p_watermark_advances %d n:p_single_outcome %d n:p_early_releases %d n:p_packed %d n:p_no_overfill %d
once: chformal -assert -remove n:p_* n:p_single_once %d
join: chformal -assert -remove n:p_* n:p_check_holds %d n:p_join_when_partner %d n:p_join_pair %d n:p_partial_not_single %d
join: chformal -cover -remove
order: chformal -cover -remove
once: chformal -cover -remove
cover: chformal -assert -remove

[files]
../rtl/common/brg_pkg.sv
../rtl/if/brg_single_if.sv
../rtl/if/brg_beat_if.sv
brg_formal_icg.sv
../rtl/common/brg_clock_gate.sv
../rtl/sort/brg_sort.sv
brg_sort_formal.sv
