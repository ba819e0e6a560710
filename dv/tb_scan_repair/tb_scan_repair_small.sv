// =============================================================================
// tb_scan_repair_small.sv: harness at the smallest sizes
// =============================================================================

module tb_scan_repair_small;
  tb_scan_repair_top #(
      .BUS_WIDTH (8),
      .N_CORES   (1),
      .MAX_CHAINS(1),
      .N_SRAMS   (1),
      .FUSE_BITS (64),
      .T_FUSE_ACC(1)
  ) harness ();
endmodule
