rtl/zmb_pkg.sv
rtl/zmb_fail_log.sv
rtl/zmb_histogram.sv
rtl/zmb_result_diag.sv
dv/unit/result_diag/diag_model_pkg.sv
dv/unit/result_diag/tb_result_diag.sv
