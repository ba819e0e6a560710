# =============================================================================
# busy_watchdog.sby: waits on busy end at the watchdog limit
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -f files.f --top zmb_shared_formal -G WATCHDOG_LIMIT=4 -G MACRO_TIMED=0 -G ABORTS=1 -G CHECK_LATENCY=0 -G CHECK_WATCHDOG=1
prep -top zmb_shared_formal

[files]
zmb_pkg.sv
zmb_pulse_timer.sv
zmb_flash_pins.sv
zmb_flash_verify.sv
zmb_flash_sequencer.sv
zmb_func_arbiter.sv
zmb_shared_top.sv
zmb_shared_standins.sv
zmb_shared_formal.sv

[file files.f]
zmb_pkg.sv
zmb_pulse_timer.sv
zmb_flash_pins.sv
zmb_flash_verify.sv
zmb_flash_sequencer.sv
zmb_func_arbiter.sv
zmb_shared_top.sv
zmb_shared_standins.sv
zmb_shared_formal.sv
