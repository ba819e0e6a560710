# =============================================================================
# synth.tcl: gatesyn run of one shipped top
# =============================================================================

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
# Words are name=value pairs. Every required name must be given once. The
# optional ones set top parameters (NAME=VALUE words), keep the inner stages
# for the equivalence check, and move the netlist.
set required {top files sdc liberty tech_lef cell_lef dont_use tie_high tie_low reset threads out}
array set arg {parameters {} stages {} netlist {}}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "synth.tcl: malformed argument '$word', expected name=value"
  }
  set arg($name) $value
}
foreach name $required {
  if {![info exists arg($name)]} {
    error "synth.tcl: argument $name is missing"
  }
}

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------
# The lists hold one source path per line, relative to the repository root.
# Any option in them is refused, so that nothing in a list is dropped unseen.
set sources {}
set list_file [open $arg(files) r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  foreach word $line {
    if {[string match "-*" $word] || [string match "+*" $word]} {
      error "synth.tcl: option '$word' in $arg(files) is not supported"
    }
    lappend sources $word
  }
}
close $list_file

set missing {}
foreach source $sources {
  if {![file isfile $source]} {
    lappend missing $source
  }
}
if {[llength $missing] > 0} {
  error "synth.tcl: $arg(files) lists missing files: $missing"
}

# -----------------------------------------------------------------------------
# Libraries and settings
# -----------------------------------------------------------------------------
read_liberty $arg(liberty)
read_lef -tech $arg(tech_lef)
read_lef -library $arg(cell_lef)

set_dont_use $arg(dont_use)
set_tie_cells -high $arg(tie_high) -low $arg(tie_low)
set_thread_count $arg(threads)
set_reset_inputs $arg(reset)

# Registers keep their polarity so that equivalence checks can pair them
set_design_rules -same_polarity

# -----------------------------------------------------------------------------
# Design and constraints
# -----------------------------------------------------------------------------
foreach parameter $arg(parameters) {
  if {![regexp {^[A-Z_][A-Z0-9_]*=[^=]+$} $parameter]} {
    error "synth.tcl: malformed top parameter '$parameter', expected NAME=VALUE"
  }
  read_rtl -parameter $parameter
}
read_rtl -top $arg(top) {*}$sources
read_sdc $arg(sdc)

# -----------------------------------------------------------------------------
# Synthesis and reports
# -----------------------------------------------------------------------------
if {$arg(stages) ne ""} {
  synthesize -stages $arg(stages)
} else {
  synthesize
}

report_results > $arg(out)/results.rpt
report_estimate -path_count 4 > $arg(out)/estimate.rpt
report_checks -path_count 20 -digits 3 > $arg(out)/setup_paths.rpt
report_checks -path_count 1000 -digits 3 -format end > $arg(out)/setup_ends.rpt
report_cell_usage -flat > $arg(out)/cells.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $arg(out)/design_rules.rpt

if {$arg(netlist) ne ""} {
  write_netlist $arg(netlist)
} else {
  write_netlist $arg(out)/$arg(top).v
}
