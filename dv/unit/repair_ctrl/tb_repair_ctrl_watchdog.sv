// =============================================================================
// tb_repair_ctrl_watchdog.sv: repair controller bench, 4-cycle busy watchdog
// =============================================================================

module tb_repair_ctrl_watchdog;

  tb_repair_ctrl #(.WATCHDOG_LIMIT(4)) u_bench ();

endmodule
