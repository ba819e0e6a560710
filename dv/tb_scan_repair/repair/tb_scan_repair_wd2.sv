// =============================================================================
// tb_scan_repair_wd2.sv: harness with a fuse watchdog of 2 cycles
// =============================================================================

// Pulses of one cycle are allowed, so that a short program pass waits on its
// encoder. The recovery stays below the watchdog, so a sound macro never
// times out.
module tb_scan_repair_wd2;
  tb_scan_repair_top #(
      .BUS_WIDTH     (16),
      .N_CORES       (2),
      .MAX_CHAINS    (4),
      .N_SRAMS       (4),
      .FUSE_BITS     (256),
      .T_FUSE_ACC    (2),
      .WATCHDOG_LIMIT(2),
      .T_FUSE_REC    (1),
      .PULSE_MIN     (1)
  ) harness ();
endmodule
