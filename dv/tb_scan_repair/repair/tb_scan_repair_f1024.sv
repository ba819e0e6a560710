// =============================================================================
// tb_scan_repair_f1024.sv: harness with room for several fuse sessions
// =============================================================================

// A slower fuse read keeps the decoder waiting on the fuses, and a chain of
// 324 bits gives runs longer than one token
module tb_scan_repair_f1024;
  tb_scan_repair_top #(
      .BUS_WIDTH (16),
      .N_CORES   (2),
      .MAX_CHAINS(4),
      .N_SRAMS   (12),
      .FUSE_BITS (1024),
      .T_FUSE_ACC(4)
  ) harness ();
endmodule
