// =============================================================================
// tb_repair_ctrl_fast.sv: repair controller bench at full size, T_FUSE_ACC 1
// =============================================================================

module tb_repair_ctrl_fast;

  tb_repair_ctrl #(
      .N_SRAMS   (32),
      .FUSE_BITS (2048),
      .T_FUSE_ACC(1)
  ) u_bench ();

endmodule
