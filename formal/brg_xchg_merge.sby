[tasks]
order
once
progress
cover

[options]
order: mode bmc
order: depth 12
once: mode bmc
once: depth 14
progress: mode bmc
progress: depth 24
cover: mode cover
cover: depth 10

[engines]
order: abc bmc3
once: abc bmc3
progress: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --top brg_xchg_merge_formal brg_pkg.sv brg_xchg_pkg.sv brg_xchg_node.sv brg_xchg_leaf.sv brg_xchg_merge.sv brg_xchg_merge_formal.sv
prep -top brg_xchg_merge_formal
order: chformal -assert -remove n:p_* n:p_monotonic %d n:p_watermark_advances %d n:p_take_one %d n:p_take_head %d
once: chformal -assert -remove n:p_* n:p_taken_emitted %d n:p_emitted_taken %d n:p_emitted_once %d
progress: chformal -assert -remove n:p_* n:p_progress %d
order: chformal -cover -remove
once: chformal -cover -remove
progress: chformal -cover -remove
cover: chformal -assert -remove

[files]
../rtl/common/brg_pkg.sv
../rtl/xchg/brg_xchg_pkg.sv
../rtl/xchg/brg_xchg_node.sv
../rtl/xchg/brg_xchg_leaf.sv
../rtl/xchg/brg_xchg_merge.sv
brg_xchg_merge_formal.sv
