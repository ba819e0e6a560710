dv/model/zmb_efuse_pkg.sv
dv/model/zmb_efuse_model.sv
dv/unit/fuse_port/tb_efuse_model.sv
