rtl/zmb_repair_pkg.sv
rtl/zmb_repair_encoder.sv
rtl/zmb_repair_decoder.sv
rtl/zmb_fuse_sequencer.sv
rtl/zmb_repair_reg.sv
rtl/zmb_repair_regs.sv
rtl/zmb_repair_load.sv
rtl/zmb_repair_program.sv
rtl/zmb_repair_ctrl.sv
dv/model/zmb_efuse_pkg.sv
dv/model/zmb_efuse_model.sv
dv/unit/repair_ctrl/repair_model_pkg.sv
dv/unit/repair_ctrl/repair_codec_bench.sv
dv/unit/repair_ctrl/tb_repair_codec.sv
dv/unit/repair_ctrl/repair_codec_flush_bench.sv
dv/unit/repair_ctrl/tb_repair_codec_flush.sv
dv/unit/repair_ctrl/tb_repair_ctrl.sv
dv/unit/repair_ctrl/tb_repair_ctrl_full.sv
dv/unit/repair_ctrl/tb_repair_ctrl_fast.sv
dv/unit/repair_ctrl/tb_repair_ctrl_medium.sv
dv/unit/repair_ctrl/tb_repair_ctrl_watchdog.sv
