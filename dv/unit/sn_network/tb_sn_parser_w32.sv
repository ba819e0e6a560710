// =============================================================================
// tb_sn_parser_w32.sv: framing bench on a bus of 32 lanes
// =============================================================================

module tb_sn_parser_w32;

  tb_sn_parser #(.BUS_WIDTH(32)) u_bench ();

endmodule
