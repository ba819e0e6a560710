rtl/zmb_pkg.sv
rtl/zmb_apb_regs.sv
dv/unit/apb_regs/tb_apb_regs.sv
