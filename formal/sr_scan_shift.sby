# =============================================================================
# sr_scan_shift.sby: a scan node shifts once per frame, only in SCAN
# =============================================================================

# A scan node at BUS_WIDTH 8 with two chains takes any stream, its own
# register writes included. A reference framer in the harness counts the
# frames of every SCAN packet from the bus and expects the shift exactly on
# the slot word of each frame of an enabled node.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories zmb_sn_pkg.sv zmb_sn_parser.sv zmb_sn_scan_node.sv zmb_sr_scan_shift_formal.sv --top zmb_sr_scan_shift_formal -G BUS_WIDTH=8 -G MAX_CHAINS=2
prep -top zmb_sr_scan_shift_formal

[files]
zmb_sn_pkg.sv
zmb_sn_parser.sv
zmb_sn_scan_node.sv
zmb_sr_scan_shift_formal.sv
