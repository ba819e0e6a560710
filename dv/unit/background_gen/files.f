rtl/zmb_pkg.sv
rtl/zmb_background_gen.sv
dv/unit/background_gen/tb_background_gen.sv
