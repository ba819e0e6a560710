// =============================================================================
// tb_fuse_port_t_acc_8.sv: fuse port testbench with T_FUSE_ACC 8
// =============================================================================

module tb_fuse_port_t_acc_8;

  tb_fuse_port #(.T_FUSE_ACC(8)) u_bench ();

endmodule
