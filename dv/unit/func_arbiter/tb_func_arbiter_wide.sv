// =============================================================================
// tb_func_arbiter_wide.sv: arbiter testbench with four macros, T_ACC 3
// =============================================================================

module tb_func_arbiter_wide;

  tb_func_arbiter #(
      .N_MACROS      (4),
      .SECTOR_BITS   (3),
      .ROW_BITS      (2),
      .COL_BITS      (3),
      .T_ACC         (3),
      .WATCHDOG_LIMIT(17)
  ) u_bench ();

endmodule
