// =============================================================================
// tb_scan_repair_ref_acc1.sv: reference sizes with T_FUSE_ACC 1
// =============================================================================

module tb_scan_repair_ref_acc1;
  tb_scan_repair_top #(
      .BUS_WIDTH     (16),
      .N_CORES       (4),
      .MAX_CHAINS    (16),
      .N_SRAMS       (32),
      .FUSE_BITS     (2048),
      .T_FUSE_ACC    (1),
      .WATCHDOG_LIMIT(1024)
  ) harness ();
endmodule
