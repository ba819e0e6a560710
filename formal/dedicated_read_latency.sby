# =============================================================================
# dedicated_read_latency.sby: dedicated read bound at T_ACC 2, T_HV 2
# =============================================================================

# The dedicated top at two macros of eight words. Each wrapper keeps its
# serial front end and its real sequencer, which runs under free ops,
# configuration, start and abort. The controller and the link master are
# replaced by free spare maps and free link resets, and the system port is
# left free. Each macro is busy exactly in its pulses and the T_HV cycles
# after them, and AHB reads are free under AHB-Lite rules.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -f files.f --top zmb_dedicated_formal -G T_ACC=2 -G T_HV=2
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
