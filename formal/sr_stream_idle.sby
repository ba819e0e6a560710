# =============================================================================
# sr_stream_idle.sby: fuse stream off and no read open between passes
# =============================================================================

# Same harness as sr_chain_owner. While no LOAD or PROGRAM pass runs, and in
# the last cycle of one, the fuse stream is off and no stream read is open.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories zmb_repair_pkg.sv zmb_repair_encoder.sv zmb_repair_decoder.sv zmb_repair_regs.sv zmb_repair_load.sv zmb_repair_program.sv zmb_repair_ctrl.sv zmb_fuse_sequencer.sv zmb_sr_repair_formal.sv --top zmb_sr_repair_formal -G CHECK=4 -G CHAIN_BITS=6 -G FUSE_BITS=64 -G T_FUSE_ACC=1 -G WATCHDOG_LIMIT=4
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
