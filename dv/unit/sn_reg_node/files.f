rtl/zmb_sn_pkg.sv
rtl/zmb_sn_parser.sv
rtl/zmb_sn_reg_node.sv
dv/unit/sn_reg_node/sn_reg_node_model_pkg.sv
dv/unit/sn_reg_node/sn_reg_node_bench.sv
dv/unit/sn_reg_node/tb_sn_reg_node.sv
