# =============================================================================
# flash_sequencer_progress.sby: every op ends within 48 cycles
# =============================================================================

# A macro of two words (one sector, one row bit), widths of one cycle and at
# most two pulses keep the longest op, a mass erase with soft programming of
# both words, near 42 cycles. The check is bounded. At depth 80 it covers
# every op taken up to cycle 31 after reset.

[options]
mode bmc
depth 80

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories zmb_pkg.sv zmb_pulse_timer.sv zmb_flash_sequencer.sv zmb_flash_sequencer_formal.sv --top zmb_flash_sequencer_formal -G CHECK_PROTOCOL=0 -G PROGRESS_LIMIT=48 -G SECTOR_BITS=0 -G COL_BITS=0 -G WIDTH_MAX=1 -G PRESCALE_MAX=0
prep -top zmb_flash_sequencer_formal

[files]
zmb_pkg.sv
zmb_pulse_timer.sv
zmb_flash_sequencer.sv
zmb_flash_sequencer_formal.sv
