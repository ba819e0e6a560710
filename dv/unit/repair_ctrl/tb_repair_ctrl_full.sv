// =============================================================================
// tb_repair_ctrl_full.sv: repair controller bench at full size, T_FUSE_ACC 4
// =============================================================================

module tb_repair_ctrl_full;

  tb_repair_ctrl #(
      .N_SRAMS   (32),
      .FUSE_BITS (2048),
      .T_FUSE_ACC(4)
  ) u_bench ();

endmodule
