# =============================================================================
# flash_sequencer.sby: one macro operation and pin hold
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories zmb_pkg.sv zmb_pulse_timer.sv zmb_flash_pins.sv zmb_flash_verify.sv zmb_flash_sequencer.sv zmb_flash_sequencer_formal.sv --top zmb_flash_sequencer_formal -G CHECK_PROGRESS=0
prep -top zmb_flash_sequencer_formal

[files]
zmb_pkg.sv
zmb_pulse_timer.sv
zmb_flash_pins.sv
zmb_flash_verify.sv
zmb_flash_sequencer.sv
zmb_flash_sequencer_formal.sv
