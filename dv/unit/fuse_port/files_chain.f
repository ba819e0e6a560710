rtl/zmb_repair_reg.sv
dv/unit/fuse_port/tb_repair_chain.sv
