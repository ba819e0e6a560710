rtl/zmb_pkg.sv
rtl/zmb_ram_1r1w.sv
rtl/zmb_controller.sv
dv/unit/controller/tb_controller_rom.sv
dv/unit/controller/tb_controller_links.sv
dv/unit/controller/tb_controller.sv
