`verilator_config

// =============================================================================
// tb_lint.vlt : lint waivers of the top testbench
// =============================================================================

// Ports and knobs are driven from classes through a virtual interface, which
// lint cannot follow.
lint_off -rule UNDRIVEN -file "*dv/top/*"
lint_off -rule UNDRIVEN -file "*dv/model/*"

// Record fields feed the vector file and reports, so many are written only.
lint_off -rule UNUSEDSIGNAL -file "*dv/top/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/*"

// The model computes in int and longint on purpose and narrows only at the word
// boundary, so widening of register fields is expected.
lint_off -rule WIDTHEXPAND -file "*dv/top/*"
lint_off -rule WIDTHEXPAND -file "*dv/model/*"
lint_off -rule WIDTHTRUNC -file "*dv/top/*"

// Constructor arguments carry the names of the members they set.
lint_off -rule VARHIDDEN -file "*dv/top/*"
lint_off -rule VARHIDDEN -file "*dv/model/*"

// Packages and checkers take the time unit of the testbench top.
lint_off -rule TIMESCALEMOD -file "*dv/*"

// The clock and the cycle counter start from a declared value in simulation only.
lint_off -rule PROCASSINIT -file "*dv/top/*"

// Each package holds the classes of its layer.
lint_off -rule DECLFILENAME -file "*dv/*_pkg.sv"
