# =============================================================================
# sr_framing.sby: two chained nodes agree on every packet boundary
# =============================================================================

# Two parsers at BUS_WIDTH 8, the second fed through the first node's bus
# register, take any stream with any valid gaps, failing headers and both
# resets. The second parser's state and word flags equal the first's of a
# cycle before.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories zmb_sn_pkg.sv zmb_sn_parser.sv zmb_sr_framing_formal.sv --top zmb_sr_framing_formal -G BUS_WIDTH=8
prep -top zmb_sr_framing_formal

[files]
zmb_sn_pkg.sv
zmb_sn_parser.sv
zmb_sr_framing_formal.sv
