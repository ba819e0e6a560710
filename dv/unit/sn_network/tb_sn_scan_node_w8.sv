// =============================================================================
// tb_sn_scan_node_w8.sv: scan node bench on a bus of 8 lanes
// =============================================================================

module tb_sn_scan_node_w8;

  tb_sn_scan_node #(
      .BUS_WIDTH   (8),
      .MAX_CHAINS  (16),
      .NODE_ADDRESS(0)
  ) u_bench ();

endmodule
