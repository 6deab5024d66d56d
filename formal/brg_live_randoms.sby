[tasks]
counts
full
cover

[options]
counts: mode prove
counts: depth 4
full: mode prove
full: depth 4
cover: mode cover
cover: depth 16

[engines]
counts: smtbmc bitwuzla
full: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
counts: read_slang --top brg_live_randoms_formal brg_pkg.sv brg_fifo.sv brg_formal_icg.sv brg_clock_gate.sv brg_live_randoms.sv brg_live_randoms_formal.sv
full: read_slang --top brg_live_randoms_formal -G COUNT_W=27 brg_pkg.sv brg_fifo.sv brg_formal_icg.sv brg_clock_gate.sv brg_live_randoms.sv brg_live_randoms_formal.sv
cover: read_slang --top brg_live_randoms_formal -G COUNT_W=3 brg_pkg.sv brg_fifo.sv brg_formal_icg.sv brg_clock_gate.sv brg_live_randoms.sv brg_live_randoms_formal.sv
prep -top brg_live_randoms_formal
counts: chformal -cover -remove
full: chformal -cover -remove
cover: chformal -assert -remove

[files]
../rtl/common/brg_pkg.sv
../rtl/common/brg_fifo.sv
brg_formal_icg.sv
../rtl/common/brg_clock_gate.sv
../rtl/live/brg_live_randoms.sv
brg_live_randoms_formal.sv
