[tasks]
stream
full
cover

[options]
stream: mode prove
stream: depth 8
full: mode prove
full: depth 8
cover: mode cover
cover: depth 16

[engines]
stream: smtbmc bitwuzla
full: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
stream: read_slang --top brg_lm_pack_formal brg_lm_pack_acc.sv brg_lm_pack_formal.sv
full: read_slang --top brg_lm_pack_formal -G PAYLOAD_W=61 -G RECORD_MAX=63 brg_lm_pack_acc.sv brg_lm_pack_formal.sv
cover: read_slang --top brg_lm_pack_formal brg_lm_pack_acc.sv brg_lm_pack_formal.sv
prep -top brg_lm_pack_formal
stream: chformal -cover -remove
full: chformal -cover -remove
cover: chformal -assert -remove

[files]
../rtl/lm/brg_lm_pack_acc.sv
brg_lm_pack_formal.sv
