# =============================================================================
# func_arbiter.sby: read grant, pin hold and exclusive claim
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-implicit-memories zmb_pkg.sv zmb_func_arbiter.sv zmb_func_arbiter_formal.sv --top zmb_func_arbiter_formal
prep -top zmb_func_arbiter_formal

[files]
zmb_pkg.sv
zmb_func_arbiter.sv
zmb_func_arbiter_formal.sv
