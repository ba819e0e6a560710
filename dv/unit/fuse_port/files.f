rtl/zmb_repair_pkg.sv
rtl/zmb_repair_reg.sv
rtl/zmb_fuse_sequencer.sv
dv/model/zmb_efuse_pkg.sv
dv/model/zmb_efuse_model.sv
dv/unit/fuse_port/tb_fuse_port.sv
dv/unit/fuse_port/tb_fuse_port_t_acc_1.sv
dv/unit/fuse_port/tb_fuse_port_t_acc_8.sv
dv/unit/fuse_port/tb_fuse_port_min_1.sv
