`verilator_config

// The register map package also serves the testbench and the C header, so
// not every address is read by the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/common/brg_reg_pkg.sv"

// Widths and record fields of the shared package are used by some units only.
lint_off -rule UNUSEDPARAM -file "*rtl/common/brg_pkg.sv"
