// =============================================================================
// tb_func_arbiter_t_acc_4.sv: arbiter testbench with T_ACC 4
// =============================================================================

module tb_func_arbiter_t_acc_4;

  tb_func_arbiter #(.T_ACC(4)) u_bench ();

endmodule
