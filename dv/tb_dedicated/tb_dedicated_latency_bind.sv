// =============================================================================
// tb_dedicated_latency_bind.sv: read latency checker in the dedicated top
// =============================================================================

// Reads that meet an abort or a link reset of their wrapper are checked too,
// because the bound holds through both on this top.
bind zmb_dedicated_top tb_read_latency_checks #(
    .N_MACROS   (N_MACROS),
    .SECTOR_BITS(SECTOR_BITS),
    .ROW_BITS   (ROW_BITS),
    .COL_BITS   (COL_BITS),
    .T_ACC      (T_ACC)
) u_read_latency_checks (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_hsel         (i_hsel),
    .i_haddr        (i_haddr),
    .i_htrans       (i_htrans),
    .i_hwrite       (i_hwrite),
    .i_hready       (i_hready),
    .o_hreadyout    (o_hreadyout),
    .o_hresp        (o_hresp),
    .o_flash_prog   (o_flash_prog),
    .o_flash_erase  (o_flash_erase),
    .o_flash_suspend(o_flash_suspend),
    .i_flash_busy   (i_flash_busy),
    .i_locked       (locked),
    .i_spare_map    (spare_map),
    .i_aborting     (1'b0)
);
