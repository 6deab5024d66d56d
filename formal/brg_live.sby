[tasks]
counts
cover

[options]
counts: mode prove
counts: depth 6
cover: mode cover
cover: depth 72

[engines]
counts: smtbmc bitwuzla
cover: smtbmc boolector

[script]
counts: read_slang --top brg_live_formal brg_pkg.sv brg_fifo.sv brg_live_ram.sv brg_live_counts.sv brg_live_formal.sv
cover: read_slang --top brg_live_formal -G WORDS=64 brg_pkg.sv brg_fifo.sv brg_live_ram.sv brg_live_counts.sv brg_live_formal.sv
setundef -undriven -anyseq
prep -top brg_live_formal
counts: chformal -cover -remove
cover: chformal -assert -remove

[files]
../rtl/common/brg_pkg.sv
../rtl/common/brg_fifo.sv
brg_live_ram.sv
../rtl/live/brg_live_counts.sv
brg_live_formal.sv
