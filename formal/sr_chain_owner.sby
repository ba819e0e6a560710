# =============================================================================
# sr_chain_owner.sby: one owner of the repair chain at any time
# =============================================================================

# The repair controller with its fuse sequencer at CHAIN_BITS 6 and FUSE_BITS
# 64 takes any register writes at most every other cycle, any node strobes,
# chain data, fuse data and busy. Chain access is read from STATUS at the
# register port. While it is held the chain takes exactly the node's strobes
# and the controller adds none, and without it the node sees no chain and an
# idle controller moves none. The induction helpers of the harness tie the
# port view and the stream reads of the apply pass to the controller state.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories zmb_repair_pkg.sv zmb_repair_encoder.sv zmb_repair_decoder.sv zmb_repair_regs.sv zmb_repair_load.sv zmb_repair_program.sv zmb_repair_ctrl.sv zmb_fuse_sequencer.sv zmb_sr_repair_formal.sv --top zmb_sr_repair_formal -G CHECK=1 -G CHAIN_BITS=6 -G FUSE_BITS=64 -G T_FUSE_ACC=1 -G WATCHDOG_LIMIT=4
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
