// =============================================================================
// tb_sn_scan_node_w32.sv: scan node bench on a bus of 32 lanes
// =============================================================================

module tb_sn_scan_node_w32;

  tb_sn_scan_node #(
      .BUS_WIDTH   (32),
      .MAX_CHAINS  (16),
      .NODE_ADDRESS(62)
  ) u_bench ();

endmodule
