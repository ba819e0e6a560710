// =============================================================================
// tb_dedicated_tacc.sv: dedicated top testbench at a longer read access time
// =============================================================================

module tb_dedicated_tacc4;
  tb_dedicated_top #(.T_ACC(4)) u_tb ();
endmodule
