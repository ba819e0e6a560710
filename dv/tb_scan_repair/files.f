-f rtl/scan_repair.f
dv/model/zmb_efuse_pkg.sv
dv/model/zmb_efuse_model.sv
dv/model/zmb_core_model.sv
dv/model/zmb_sram_model.sv
dv/tb_scan_repair/tb_sn_if.sv
dv/tb_scan_repair/tb_sn_pkg.sv
dv/tb_scan_repair/tb_sn_model_pkg.sv
dv/tb_scan_repair/tb_repair_model_pkg.sv
dv/tb_scan_repair/tb_sn_invariants.sv
+incdir+dv/tb_scan_repair
dv/tb_scan_repair/tb_scan_repair_top.sv
dv/tb_scan_repair/tb_scan_repair_w8.sv
dv/tb_scan_repair/tb_scan_repair_w16.sv
dv/tb_scan_repair/tb_scan_repair_w32.sv
dv/tb_scan_repair/tb_scan_repair_small.sv
dv/tb_scan_repair/tb_scan_repair_wide.sv
dv/tb_scan_repair/tb_sr_formal_bind.sv
