[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --top brg_fifo_formal brg_formal_icg.sv brg_fifo.sv brg_fifo_formal.sv
prep -top brg_fifo_formal
prove: chformal -cover -remove
cover: chformal -assert -remove

[files]
../rtl/common/brg_fifo.sv
brg_formal_icg.sv
brg_fifo_formal.sv
