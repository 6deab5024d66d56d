`verilator_config

// The register map package also serves the testbench and the C header, so
// not every address is read by the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/common/brg_reg_pkg.sv"

// Widths and record fields of the shared package are used by some units only.
lint_off -rule UNUSEDPARAM -file "*rtl/common/brg_pkg.sv"

// Cell and macro declarations carry ports only; their bodies are in the libraries.
lint_off -rule UNUSEDSIGNAL -file "*syn/brg_cells.sv"
lint_off -rule UNDRIVEN -file "*syn/brg_cells.sv"
lint_off -rule DECLFILENAME -file "*syn/brg_cells.sv"
lint_off -rule MULTITOP -file "*syn/brg_cells.sv"

// The zero-sum flag rides in the position record for the checkers and
// waveforms. The energy stage needs only S, which is zero then.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/brg_anger_if.sv" -match "*'data'[0]*"

// Delayed words are exempt from the tag order, so list mode never reads the
// open time of a delayed pair.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/brg_coinc_if.sv" -match "*'delayed'[55:0]*"

// Tags carry coarse times, so list mode reads only the coarse part of the
// prompt watermark.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/brg_coinc_if.sv" -match "*'wm'[11:0]*"

// The macro tables are indexed by small kind numbers, and a column narrower
// than its macro leaves the macro's top bits unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/brg_ram_sp.sv" -match "*'kind'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/brg_ram_sp.sv" -match "*'tile_rdata'*"
