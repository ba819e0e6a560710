// =============================================================================
// lint_waivers.vlt: Verilator lint waivers, one reason each
// =============================================================================

`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/zmb_pkg.sv"  // package constants also serve the testbenches and the register header
