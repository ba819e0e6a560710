// =============================================================================
// coverage.vlt: coverage builds measure lines and branches of the RTL only
// =============================================================================

`verilator_config

// Testbenches, models and the simulator's own class library are left out.
// Cover statements stay counted, because coverage_off leaves them on.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
