// =============================================================================
// tb_flash_sequencer_t_hv_3.sv: sequencer testbench with T_HV 3
// =============================================================================

module tb_flash_sequencer_t_hv_3;

  tb_flash_sequencer #(.T_HV(3)) u_bench ();

endmodule
