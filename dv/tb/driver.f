+define+ZMB_DRIVER_TEST
+incdir+dv/tb
-f dv/tb/files.f
dv/tb/tb_driver.c
