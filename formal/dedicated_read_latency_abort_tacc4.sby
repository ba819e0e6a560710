# =============================================================================
# dedicated_read_latency_abort_tacc4.sby: dedicated read bound with aborts at T_ACC 4
# =============================================================================

# Aborts and link resets are free. An abort that ends a test read in flight
# enters S_ABORT and yields at the edge where the read ends, so a read that
# waited for it still ends by L_idle + 4.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -f files.f --top zmb_dedicated_formal -G T_ACC=4 -G T_HV=2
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
