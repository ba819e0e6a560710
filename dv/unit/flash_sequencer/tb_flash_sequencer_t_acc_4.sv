// =============================================================================
// tb_flash_sequencer_t_acc_4.sv: sequencer testbench with T_ACC 4
// =============================================================================

module tb_flash_sequencer_t_acc_4;

  tb_flash_sequencer #(.T_ACC(4)) u_bench ();

endmodule
