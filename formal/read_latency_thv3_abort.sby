# =============================================================================
# read_latency_thv3_abort.sby: read within L_idle + 4 with aborts at T_HV 3
# =============================================================================

# An abort that lowers an erase parked for the port, just after the port has
# released it, meets a new read that waits out the T_HV recovery.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -f files.f --top zmb_shared_formal -G T_ACC=2 -G T_HV=3 -G ABORTS=1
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
