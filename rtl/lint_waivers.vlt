// =============================================================================
// lint_waivers.vlt: Verilator lint waivers, one reason each
// =============================================================================

`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/zmb_pkg.sv"  // package constants also serve the testbenches and the register header
lint_off -rule VARHIDDEN -file "*rtl/zmb_flash_sequencer.sv" -match "*upper scope: '_*"  // names that Verilator itself declares for the progress assertion; project names never start with an underscore
lint_off -rule UNUSEDPARAM -file "*rtl/zmb_sn_pkg.sv"  // package constants also serve the testbenches and the register header
lint_off -rule UNUSEDPARAM -file "*rtl/zmb_repair_pkg.sv"  // package constants also serve the testbenches and the register header
lint_off -rule UNUSEDSIGNAL -file "*rtl/zmb_scan_repair_top.sv" -match "*node_scan_enable*"  // the repair registers shift on the shift enable alone and have no scan enable
