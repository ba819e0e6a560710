# =============================================================================
# zmb.sdc: clock and port budgets of the shipped tops
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 15.625

create_clock -name core_clk -period $clk_period [get_ports i_clk]

# PLL jitter and the skew that clock tree synthesis leaves
set_clock_uncertainty -setup 0.30 [get_clocks core_clk]
set_clock_uncertainty -hold  0.10 [get_clocks core_clk]

# -----------------------------------------------------------------------------
# Port environment
# -----------------------------------------------------------------------------
# A bus-strength buffer drives every input, and every output sees about 10 fF
# of route and receiver pins
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Budgets are the time spent outside the block, as shares of the period for
# the maximum and in nanoseconds for the minimum. Every port that is not the
# clock must fall into exactly one group below, and a port left over stops
# the run. The groups of the other top find no ports and are skipped.
set budgeted_ports {}

proc note_budgeted {ports} {
  global budgeted_ports
  foreach port $ports {
    set name [get_full_name $port]
    if {[lsearch -exact $budgeted_ports $name] >= 0} {
      error "port $name is in two budget groups"
    }
    lappend budgeted_ports $name
  }
}

proc budget_inputs {patterns max_share min_delay} {
  global clk_period
  set ports [get_ports -quiet $patterns]
  if {[llength $ports] == 0} {
    return
  }
  set_input_delay -clock core_clk -max [expr {$max_share * $clk_period}] $ports
  set_input_delay -clock core_clk -min $min_delay $ports
  note_budgeted $ports
}

proc budget_outputs {patterns max_share min_delay} {
  global clk_period
  set ports [get_ports -quiet $patterns]
  if {[llength $ports] == 0} {
    return
  }
  set_output_delay -clock core_clk -max [expr {$max_share * $clk_period}] $ports
  set_output_delay -clock core_clk -min $min_delay $ports
  note_budgeted $ports
}

#             ports                                    max    min (ns)
# Reset comes from the system synchronizer beside the block, held 0.3 ns
budget_inputs  {i_rst_n}                                0.20   0.30
# The network reset comes through the tester's own synchronizer
budget_inputs  {i_sn_rst_n}                             0.20   0.30

# APB requests leave the bridge's flops through its decode, never before 0.5 ns
budget_inputs  {i_psel i_penable i_pwrite i_paddr
                i_pwdata i_pstrb i_pprot}               0.40   0.50
# PRDATA and PSLVERR pass the bridge's read mux to flops with 0.2 ns hold
budget_outputs {o_prdata o_pready o_pslverr}            0.40  -0.20
# The interrupt controller registers the level at once, with 0.2 ns hold
budget_outputs {o_irq}                                  0.20  -0.20

# The AHB address phase passes the interconnect's decode, never before 0.5 ns
budget_inputs  {i_hsel i_haddr i_htrans i_hwrite i_hsize
                i_hburst i_hprot i_hwdata i_hready}     0.50   0.50
# HREADYOUT fans out to every slave as HREADY, receivers need 0.2 ns hold
budget_outputs {o_hreadyout o_hresp o_hrdata
                o_hrdata_check}                         0.50  -0.20

# Macro read data settles late in the last access cycle and holds 0.5 ns
budget_inputs  {i_flash_rdata i_flash_busy}             0.40   0.50
# The macro latches its inputs after a long route and needs 0.2 ns hold
budget_outputs {o_flash_*}                              0.30  -0.20

# The host drives the system port from its flops, never before 0.5 ns
budget_inputs  {i_sys_*}                                0.40   0.50
# The host registers the response, with 0.2 ns hold
budget_outputs {o_sys_*}                                0.40  -0.20
# The host registers the status levels at once, with 0.2 ns hold
budget_outputs {o_done o_fail o_halted}                 0.20  -0.20

# The tester pins reach the first node from the pad ring's flops
budget_inputs  {i_sn_valid i_sn_data}                   0.40   0.50
# The last node's flops drive the return pins, 0.2 ns hold at the pad ring
budget_outputs {o_sn_valid o_sn_data o_sn_error}        0.40  -0.20
# Chain controls cross to the cores' chain heads, a long route with 0.2 ns
# hold, and the chain tails come back from the cores' flops
budget_outputs {o_core_*}                               0.30  -0.20
budget_inputs  {i_core_scan_out}                        0.30   0.50
# Repair pins change only at an update and feed the SRAMs' decoders
budget_outputs {o_sram_repair}                          0.30  -0.20
# The fuse macro settles its read data late in the access and holds 0.5 ns
budget_inputs  {i_fuse_rdata i_fuse_busy}               0.40   0.50
budget_outputs {o_fuse_*}                               0.30  -0.20
# System status levels are registered at once, with 0.2 ns hold
budget_outputs {o_repair_valid o_repair_error}          0.20  -0.20

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# None. The reset is synchronous and timed as data, and every path is a
# single-cycle path of core_clk. The asynchronous reset pins of the flops are
# tied off, so only data pins are timed at every stage, also before placement
# while reset nets are still unbuffered.

# -----------------------------------------------------------------------------
# Completeness
# -----------------------------------------------------------------------------
set unbudgeted_ports {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  if {[lsearch -exact $budgeted_ports $name] < 0} {
    lappend unbudgeted_ports $name
  }
}
if {[llength $unbudgeted_ports] > 0} {
  error "ports without a delay budget: $unbudgeted_ports"
}
