// =============================================================================
// tb_fuse_port_t_acc_1.sv: fuse port testbench with T_FUSE_ACC 1
// =============================================================================

module tb_fuse_port_t_acc_1;

  tb_fuse_port #(.T_FUSE_ACC(1)) u_bench ();

endmodule
