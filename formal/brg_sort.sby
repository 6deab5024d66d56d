[tasks]
order
once
cover

[options]
order: mode bmc
order: depth 12
once: mode bmc
once: depth 10
cover: mode cover
cover: depth 12

[engines]
order: abc bmc3
once: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top brg_sort_formal brg_pkg.sv brg_single_if.sv brg_beat_if.sv brg_formal_icg.sv brg_clock_gate.sv brg_sort.sv brg_sort_formal.sv
prep -top brg_sort_formal
order: chformal -assert -remove n:p_* n:p_monotonic %d n:p_watermark_advances %d n:p_single_outcome %d n:p_early_releases %d n:p_packed %d n:p_no_overfill %d
once: chformal -assert -remove n:p_* n:p_single_once %d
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
