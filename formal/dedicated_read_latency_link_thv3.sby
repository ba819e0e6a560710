# =============================================================================
# dedicated_read_latency_link_thv3.sby: dedicated read bound with link resets at T_HV 3
# =============================================================================

# Link resets are free and aborts are left out. A link reset that meets a
# preempted program pulse keeps the channel until the edge after busy falls,
# so at T_HV 3 the read ends at L_idle + 5. This job is on the known-issues
# list.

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
zmb_flash_sequencer.sv
zmb_func_arbiter.sv
zmb_wrapper_serial.sv
zmb_dedicated_top.sv
zmb_dedicated_standins.sv
zmb_dedicated_formal.sv

[file files.f]
zmb_pkg.sv
zmb_pulse_timer.sv
zmb_flash_sequencer.sv
zmb_func_arbiter.sv
zmb_wrapper_serial.sv
zmb_dedicated_top.sv
zmb_dedicated_standins.sv
zmb_dedicated_formal.sv
