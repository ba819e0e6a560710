rtl/zmb_pkg.sv
rtl/zmb_pulse_timer.sv
rtl/zmb_flash_pins.sv
rtl/zmb_flash_verify.sv
rtl/zmb_flash_sequencer.sv
+incdir+dv/unit/flash_sequencer
dv/unit/flash_sequencer/tb_flash_sequencer.sv
dv/unit/flash_sequencer/tb_flash_sequencer_t_acc_4.sv
dv/unit/flash_sequencer/tb_flash_sequencer_t_hv_3.sv
