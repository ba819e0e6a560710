rtl/zmb_pkg.sv
rtl/zmb_address_gen.sv
dv/unit/address_gen/tb_walk_model_pkg.sv
dv/unit/address_gen/tb_address_gen.sv
