`verilator_config
// =============================================================================
// coverage.vlt : no line or branch points outside the shipped RTL
// =============================================================================

// Testbenches, simulation models and bound checkers are left out of the
// figures, so their points are not built. Cover properties and covergroups in
// these files are still counted.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/sim/*"
coverage_off -file "*_checker.sv"
