# =============================================================================
# op_queue.sby: op queue order, loss and duplication at depth 3
# =============================================================================

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories zmb_pkg.sv zmb_op_queue.sv zmb_op_queue_formal.sv --top zmb_op_queue_formal
prep -top zmb_op_queue_formal

[files]
zmb_pkg.sv
zmb_op_queue.sv
zmb_op_queue_formal.sv
