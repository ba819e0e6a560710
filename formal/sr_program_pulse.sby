# =============================================================================
# sr_program_pulse.sby: program pulses only with the enable, in a PROGRAM
# =============================================================================

# Same harness as sr_chain_owner. A fuse pulse comes only with the program
# enable, and both only while STATUS shows a running PROGRAM. Where a pulse
# may land is proven by sr_pulse_address.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories zmb_repair_pkg.sv zmb_repair_encoder.sv zmb_repair_decoder.sv zmb_repair_regs.sv zmb_repair_load.sv zmb_repair_program.sv zmb_repair_ctrl.sv zmb_fuse_sequencer.sv zmb_sr_repair_formal.sv --top zmb_sr_repair_formal -G CHECK=2 -G CHAIN_BITS=6 -G FUSE_BITS=64 -G T_FUSE_ACC=1 -G WATCHDOG_LIMIT=4
prep -top zmb_sr_repair_formal

[files]
zmb_repair_pkg.sv
zmb_repair_encoder.sv
zmb_repair_decoder.sv
zmb_repair_regs.sv
zmb_repair_load.sv
zmb_repair_program.sv
zmb_repair_ctrl.sv
zmb_fuse_sequencer.sv
zmb_sr_repair_formal.sv
