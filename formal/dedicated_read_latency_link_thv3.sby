# =============================================================================
# dedicated_read_latency_link_thv3.sby: dedicated read bound with link resets at T_HV 3
# =============================================================================

# Link resets of any length are free and aborts are left out. A wrapper in
# reset yields at its first edge, so a link reset that meets a preempted
# program pulse does not hold the read past busy low.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -f files.f --top zmb_dedicated_formal -G T_ACC=2 -G T_HV=3 -G ABORTS=0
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
