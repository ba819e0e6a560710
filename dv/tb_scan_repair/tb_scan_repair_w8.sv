// =============================================================================
// tb_scan_repair_w8.sv: harness on a 8-lane bus
// =============================================================================

module tb_scan_repair_w8;
  tb_scan_repair_top #(
      .BUS_WIDTH (8),
      .N_CORES   (2),
      .MAX_CHAINS(4),
      .N_SRAMS   (4),
      .FUSE_BITS (256),
      .T_FUSE_ACC(2)
  ) harness ();
endmodule
