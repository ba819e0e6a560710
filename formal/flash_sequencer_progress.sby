# =============================================================================
# flash_sequencer_progress.sby: every op ends within 48 cycles
# =============================================================================

# A macro of two words (one sector, one row bit), widths of one cycle and at
# most two pulses keep every op short: the bound holds at 43 cycles and
# fails at 42. The proof is by induction, at a depth above the bound because
# the counter restarts at every take and only a window that reaches back to
# a take ties it to the sequencer state. The strengthening invariants of the
# harness rule out unreachable stalls, such as a pulse held with no preempt
# or a pulse count past its maximum.

[options]
mode prove
depth 52

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories zmb_pkg.sv zmb_pulse_timer.sv zmb_flash_pins.sv zmb_flash_verify.sv zmb_flash_sequencer.sv zmb_flash_sequencer_formal.sv --top zmb_flash_sequencer_formal -G CHECK_PROTOCOL=0 -G PROGRESS_LIMIT=48 -G SECTOR_BITS=0 -G COL_BITS=0 -G WIDTH_MAX=1 -G PRESCALE_MAX=0
prep -top zmb_flash_sequencer_formal

[files]
zmb_pkg.sv
zmb_pulse_timer.sv
zmb_flash_pins.sv
zmb_flash_verify.sv
zmb_flash_sequencer.sv
zmb_flash_sequencer_formal.sv
