// =============================================================================
// tb_scan_repair_wide.sv: harness with every lane of a 32-lane bus
// =============================================================================

module tb_scan_repair_wide;
  tb_scan_repair_top #(
      .BUS_WIDTH (32),
      .N_CORES   (5),
      .MAX_CHAINS(32),
      .N_SRAMS   (3),
      .FUSE_BITS (512),
      .T_FUSE_ACC(8)
  ) harness ();
endmodule
