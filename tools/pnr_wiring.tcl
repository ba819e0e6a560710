# =============================================================================
# pnr_wiring.tcl: metal connectivity check of a routed layout
# =============================================================================

# The router takes no words after its script, so the layout (WIRING_ODB) and
# the report (WIRING_REPORT) come from the environment
foreach name {WIRING_ODB WIRING_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "pnr_wiring.tcl: $name is not set"
  }
}

read_db $::env(WIRING_ODB)

# Opens, dead ends, rings and joints, found by following the metal alone
set faults [check_wiring -verbose]

set report [open $::env(WIRING_REPORT) w]
puts $report "wiring_faults $faults"
close $report
