rtl/zmb_pkg.sv
rtl/zmb_func_arbiter.sv
dv/unit/func_arbiter/tb_func_arbiter_pkg.sv
dv/unit/func_arbiter/tb_func_arbiter_macro.sv
dv/unit/func_arbiter/tb_func_arbiter_stub.sv
dv/unit/func_arbiter/tb_func_arbiter.sv
dv/unit/func_arbiter/tb_func_arbiter_wide.sv
dv/unit/func_arbiter/tb_func_arbiter_t_acc_4.sv
