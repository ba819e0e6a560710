-f rtl/dedicated.f
dv/model/zmb_flash_pkg.sv
dv/model/zmb_flash_model.sv
dv/tb/zmb_stim_pkg.sv
dv/tb_dedicated/tb_dedicated_pkg.sv
dv/tb_dedicated/tb_dedicated_probe.sv
dv/tb/tb_known_outputs.sv
dv/tb_dedicated/tb_dedicated_top.sv
dv/tb_dedicated/tb_dedicated_tacc.sv
dv/tb/tb_read_latency_checks.sv
dv/tb_dedicated/tb_dedicated_latency_bind.sv
