// =============================================================================
// tb_scan_repair_wd3.sv: harness with a fuse watchdog of 3 cycles
// =============================================================================

// Pulses of one cycle are allowed, so that a short program pass waits on its
// encoder. The recovery stays below the watchdog, so a sound macro never
// times out.
module tb_scan_repair_wd3;
  tb_scan_repair_top #(
      .BUS_WIDTH     (16),
      .N_CORES       (2),
      .MAX_CHAINS    (4),
      .N_SRAMS       (4),
      .FUSE_BITS     (256),
      .T_FUSE_ACC    (2),
      .WATCHDOG_LIMIT(3),
      .T_FUSE_REC    (2),
      .PULSE_MIN     (1)
  ) harness ();
endmodule
