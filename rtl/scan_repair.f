rtl/zmb_sn_pkg.sv
rtl/zmb_repair_pkg.sv
rtl/zmb_sn_parser.sv
rtl/zmb_sn_scan_node.sv
rtl/zmb_sn_reg_node.sv
rtl/zmb_repair_reg.sv
rtl/zmb_fuse_sequencer.sv
rtl/zmb_repair_encoder.sv
rtl/zmb_repair_decoder.sv
rtl/zmb_repair_regs.sv
rtl/zmb_repair_load.sv
rtl/zmb_repair_program.sv
rtl/zmb_repair_ctrl.sv
rtl/zmb_scan_repair_top.sv
