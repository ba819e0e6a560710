rtl/zmb_pkg.sv
dv/model/zmb_flash_pkg.sv
dv/model/zmb_flash_model.sv
dv/unit/flash_model/tb_flash_model.sv
