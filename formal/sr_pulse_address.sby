# =============================================================================
# sr_pulse_address.sby: pulses only inside the session of the size pass
# =============================================================================

# Same harness as sr_chain_owner. Every pulse request of the program pass and
# every pulse at the fuse pins lies at or above FUSE_END and below the session
# end fixed by the size pass. The chain may return another image in any
# rotation.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories zmb_repair_pkg.sv zmb_repair_encoder.sv zmb_repair_decoder.sv zmb_repair_regs.sv zmb_repair_load.sv zmb_repair_program.sv zmb_repair_ctrl.sv zmb_fuse_sequencer.sv zmb_sr_repair_formal.sv --top zmb_sr_repair_formal -G CHECK=5 -G CHAIN_BITS=6 -G FUSE_BITS=64 -G T_FUSE_ACC=1 -G WATCHDOG_LIMIT=4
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
