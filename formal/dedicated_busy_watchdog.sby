# =============================================================================
# dedicated_busy_watchdog.sby: dedicated waits end at the watchdog limit
# =============================================================================

# Busy of each macro is free, so every wait can meet a busy that never ends.
# Link resets and aborts are free, as in dedicated_read_latency.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -f files.f --top zmb_dedicated_formal -G WATCHDOG_LIMIT=4 -G MACRO_TIMED=0 -G CHECK_LATENCY=0 -G CHECK_WATCHDOG=1
prep -top zmb_dedicated_formal

[files]
zmb_pkg.sv
zmb_pulse_timer.sv
zmb_flash_pins.sv
zmb_flash_verify.sv
zmb_flash_sequencer.sv
zmb_func_arbiter.sv
zmb_wrapper_serial.sv
zmb_dedicated_top.sv
zmb_dedicated_standins.sv
zmb_dedicated_formal.sv

[file files.f]
zmb_pkg.sv
zmb_pulse_timer.sv
zmb_flash_pins.sv
zmb_flash_verify.sv
zmb_flash_sequencer.sv
zmb_func_arbiter.sv
zmb_wrapper_serial.sv
zmb_dedicated_top.sv
zmb_dedicated_standins.sv
zmb_dedicated_formal.sv
