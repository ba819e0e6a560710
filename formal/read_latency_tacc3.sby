# =============================================================================
# read_latency_tacc3.sby: read within L_idle + 4 at T_ACC 3, T_HV 2
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories -f files.f --top zmb_shared_formal -G T_ACC=3 -G T_HV=2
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
