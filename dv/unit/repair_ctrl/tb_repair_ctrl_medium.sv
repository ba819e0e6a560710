// =============================================================================
// tb_repair_ctrl_medium.sv: repair controller bench at full size, T_FUSE_ACC 2
// =============================================================================

module tb_repair_ctrl_medium;

  tb_repair_ctrl #(
      .N_SRAMS   (32),
      .FUSE_BITS (2048),
      .T_FUSE_ACC(2)
  ) u_bench ();

endmodule
