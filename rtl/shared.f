rtl/zmb_pkg.sv
rtl/zmb_background_gen.sv
rtl/zmb_address_gen.sv
rtl/zmb_op_queue.sv
rtl/zmb_march_decoder.sv
rtl/zmb_pulse_timer.sv
rtl/zmb_flash_pins.sv
rtl/zmb_flash_verify.sv
rtl/zmb_flash_sequencer.sv
rtl/zmb_fail_log.sv
rtl/zmb_histogram.sv
rtl/zmb_result_diag.sv
rtl/zmb_func_arbiter.sv
rtl/zmb_wrapper.sv
rtl/zmb_apb_regs.sv
rtl/zmb_shared_top.sv
