rtl/zmb_pkg.sv
rtl/zmb_background_gen.sv
rtl/zmb_address_gen.sv
rtl/zmb_op_queue.sv
rtl/zmb_march_decoder.sv
dv/unit/address_gen/tb_walk_model_pkg.sv
dv/unit/march_decoder/tb_march_decoder.sv
