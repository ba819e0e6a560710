+define+ZMB_DRIVER_TEST
+incdir+dv/tb
+incdir+dv/tb_dedicated
-f dv/tb_dedicated/files.f
dv/tb/tb_driver.c
