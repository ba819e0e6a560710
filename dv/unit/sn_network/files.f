rtl/zmb_sn_pkg.sv
rtl/zmb_sn_parser.sv
rtl/zmb_sn_scan_node.sv
dv/unit/sn_network/tb_sn_pkg.sv
dv/unit/sn_network/tb_sn_parser.sv
dv/unit/sn_network/tb_sn_parser_w8.sv
dv/unit/sn_network/tb_sn_parser_w32.sv
dv/unit/sn_network/tb_sn_scan_node.sv
dv/unit/sn_network/tb_sn_scan_node_w8.sv
dv/unit/sn_network/tb_sn_scan_node_w32.sv
