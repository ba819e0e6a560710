-f rtl/dedicated.f
dv/model/zmb_flash_pkg.sv
dv/model/zmb_flash_model.sv
dv/unit/controller/tb_controller_top.sv
