// =============================================================================
// tb_scan_repair_w16.sv: harness on a 16-lane bus
// =============================================================================

module tb_scan_repair_w16;
  tb_scan_repair_top #(
      .BUS_WIDTH (16),
      .N_CORES   (3),
      .MAX_CHAINS(8),
      .N_SRAMS   (4),
      .FUSE_BITS (256),
      .T_FUSE_ACC(2)
  ) harness ();
endmodule
