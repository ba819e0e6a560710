// =============================================================================
// tb_fuse_port_min_1.sv: fuse port testbench with one-cycle macro minimums
// =============================================================================

module tb_fuse_port_min_1;

  tb_fuse_port #(.MIN_TIMES(1)) u_bench ();

endmodule
