// =============================================================================
// tb_dedicated_tacc.sv: dedicated top testbench at longer read access times
// =============================================================================

module tb_dedicated_tacc4;
  tb_dedicated_top #(.T_ACC(4)) u_tb ();
endmodule

module tb_dedicated_tacc3;
  tb_dedicated_top #(.T_ACC(3)) u_tb ();
endmodule
