// =============================================================================
// tb_sn_parser_w8.sv: framing bench on a bus of 8 lanes
// =============================================================================

module tb_sn_parser_w8;

  tb_sn_parser #(.BUS_WIDTH(8)) u_bench ();

endmodule
