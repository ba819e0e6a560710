rtl/zmb_pkg.sv
dv/model/zmb_flash_pkg.sv
dv/model/zmb_flash_model.sv
dv/gate/tb_gate_shared.sv
