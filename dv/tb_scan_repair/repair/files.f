-f dv/tb_scan_repair/files.f
dv/tb_scan_repair/repair/tb_scan_repair_f1024.sv
dv/tb_scan_repair/repair/tb_scan_repair_ref_acc1.sv
dv/tb_scan_repair/repair/tb_scan_repair_ref_acc2.sv
