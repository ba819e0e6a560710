# =============================================================================
# fail_log.sby: fail log accounting, clear rules and order
# =============================================================================

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories zmb_pkg.sv zmb_fail_log.sv zmb_fail_log_formal.sv --top zmb_fail_log_formal
prep -top zmb_fail_log_formal

[files]
zmb_pkg.sv
zmb_fail_log.sv
zmb_fail_log_formal.sv
