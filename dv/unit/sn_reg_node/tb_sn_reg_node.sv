// =============================================================================
// tb_sn_reg_node.sv: register node benches at bus widths 8, 16 and 32
// =============================================================================

module tb_sn_reg_node_w8;
  sn_reg_node_bench #(
      .BUS_WIDTH   (8),
      .NODE_ADDRESS(0)
  ) bench ();
endmodule

module tb_sn_reg_node_w16;
  sn_reg_node_bench #(
      .BUS_WIDTH   (16),
      .NODE_ADDRESS(5)
  ) bench ();
endmodule

module tb_sn_reg_node_w32;
  sn_reg_node_bench #(
      .BUS_WIDTH   (32),
      .NODE_ADDRESS(62)
  ) bench ();
endmodule
