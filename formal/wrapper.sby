# =============================================================================
# wrapper.sby: WIR and configuration hold while locked
# =============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -f files.f --top zmb_wrapper_formal
prep -top zmb_wrapper_formal

[files]
zmb_pkg.sv
zmb_background_gen.sv
zmb_address_gen.sv
zmb_op_queue.sv
zmb_march_decoder.sv
zmb_pulse_timer.sv
zmb_flash_pins.sv
zmb_flash_verify.sv
zmb_flash_sequencer.sv
zmb_fail_log.sv
zmb_histogram.sv
zmb_result_diag.sv
zmb_wrapper.sv
zmb_wrapper_formal.sv

[file files.f]
zmb_pkg.sv
zmb_background_gen.sv
zmb_address_gen.sv
zmb_op_queue.sv
zmb_march_decoder.sv
zmb_pulse_timer.sv
zmb_flash_pins.sv
zmb_flash_verify.sv
zmb_flash_sequencer.sv
zmb_fail_log.sv
zmb_histogram.sv
zmb_result_diag.sv
zmb_wrapper.sv
zmb_wrapper_formal.sv
