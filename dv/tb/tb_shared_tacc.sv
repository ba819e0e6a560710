// =============================================================================
// tb_shared_tacc.sv: shared top testbench at longer read access times
// =============================================================================

module tb_shared_tacc3;
  tb_shared_top #(.T_ACC(3)) u_tb ();
endmodule

module tb_shared_tacc4;
  tb_shared_top #(.T_ACC(4)) u_tb ();
endmodule
