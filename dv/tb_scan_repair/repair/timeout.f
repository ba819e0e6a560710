-f dv/tb_scan_repair/files.f
dv/tb_scan_repair/repair/tb_scan_repair_wd2.sv
dv/tb_scan_repair/repair/tb_scan_repair_wd3.sv
dv/tb_scan_repair/repair/tb_scan_repair_wd4.sv
