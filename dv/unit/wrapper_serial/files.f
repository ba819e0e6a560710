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
rtl/zmb_wrapper.sv
rtl/zmb_wrapper_serial.sv
rtl/zmb_link_master.sv
dv/model/zmb_flash_pkg.sv
dv/model/zmb_flash_model.sv
dv/unit/wrapper_serial/tb_wrapper_serial.sv
