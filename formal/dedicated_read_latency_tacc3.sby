# =============================================================================
# dedicated_read_latency_tacc3.sby: dedicated read bound at T_ACC 3, T_HV 2
# =============================================================================

# Aborts and link resets are free, as in dedicated_read_latency.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -f files.f --top zmb_dedicated_formal -G T_ACC=3 -G T_HV=2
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
