-f rtl/shared.f
dv/model/zmb_flash_pkg.sv
dv/model/zmb_flash_model.sv
dv/tb/zmb_tb_if.sv
dv/tb/tb_shared_cover.sv
dv/cover/tb_shared_state_cover.sv
dv/tb/zmb_stim_pkg.sv
dv/tb/zmb_tb_pkg.sv
dv/tb/tb_shared_top.sv
dv/tb/tb_read_latency_checks.sv
dv/tb/tb_read_latency_bind.sv
dv/tb/tb_known_outputs.sv
dv/tb/tb_shared_tacc.sv
