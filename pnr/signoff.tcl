# =============================================================================
# signoff.tcl: final figures per corner, routing and DRC
# =============================================================================

set signoff_corners   $::env(CORNERS)
set signoff_reports   $::env(REPORTS_DIR)
set signoff_max_paths 50

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
set signoff_block [ord::get_db_block]
set signoff_physical [find_physical_only_masters]

set signoff_cells 0
foreach inst [$signoff_block getInsts] {
  if {[lsearch -exact $signoff_physical [[$inst getMaster] getName]] < 0} {
    incr signoff_cells
  }
}

set signoff_core [$signoff_block getCoreArea]
set signoff_die  [$signoff_block getDieArea]
set signoff_dbu  [$signoff_block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A net with fewer than two pins needs no wire
set signoff_to_route 0
set signoff_routed   0
set signoff_open     {}
foreach net [$signoff_block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signoff_to_route
  if {[$net getWire] ne "NULL"} {
    incr signoff_routed
  } elseif {[llength $signoff_open] < 20} {
    lappend signoff_open [$net getName]
  }
}

# -----------------------------------------------------------------------------
# DRC of the final layout
# -----------------------------------------------------------------------------
# Checked again after fill, because the router's own report ends before it
drt::check_drc -output_file $signoff_reports/6_final_drc.rpt -marker_name SIGNOFF

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
# The scenes carry the names of the corners
proc signoff_worst {delay corner} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner \
    -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    error "signoff.tcl: no $delay path timed at the $corner corner"
  }
  return [get_property [lindex $paths 0] slack]
}

# Logic depth counts the cells between the start and end points. A port
# belongs to the top cell, whose name is empty.
proc signoff_depth {path} {
  set cells {}
  foreach point [get_property $path points] {
    set name [get_full_name [get_cells -quiet -of_objects [get_property $point pin]]]
    if {$name ne "" && [lsearch -exact $cells $name] < 0} {
      lappend cells $name
    }
  }
  set points [get_property $path points]
  foreach point [list [lindex $points 0] [lindex $points end]] {
    set name [get_full_name [get_cells -quiet -of_objects [get_property $point pin]]]
    set index [lsearch -exact $cells $name]
    if {$name ne "" && $index >= 0} {
      set cells [lreplace $cells $index $index]
    }
  }
  return [llength $cells]
}

set report [open $signoff_reports/6_signoff.rpt w]
puts $report "design          $::env(DESIGN_NAME)"
puts $report "cells           $signoff_cells"
puts $report [format "area_um2        %.1f" [expr {[rsz::design_area] * 1e12}]]
puts $report [format "utilization     %.2f" [expr {[rsz::utilization] * 100}]]
puts $report [format "core_um         %.2f %.2f" \
  [expr {double([$signoff_core dx]) / $signoff_dbu}] \
  [expr {double([$signoff_core dy]) / $signoff_dbu}]]
puts $report [format "die_um          %.2f %.2f" \
  [expr {double([$signoff_die dx]) / $signoff_dbu}] \
  [expr {double([$signoff_die dy]) / $signoff_dbu}]]
foreach clock [all_clocks] {
  puts $report [format "clock           %s %.4f" [get_name $clock] [get_property $clock period]]
}
puts $report "nets_to_route   $signoff_to_route"
puts $report "nets_routed     $signoff_routed"
foreach name $signoff_open {
  puts $report "net_open        $name"
}
foreach corner $signoff_corners {
  puts $report [format "corner          %-6s setup %.4f hold %.4f" $corner \
    [signoff_worst max $corner] [signoff_worst min $corner]]
}
close $report

# -----------------------------------------------------------------------------
# Failing paths
# -----------------------------------------------------------------------------
set report [open $signoff_reports/6_failing_paths.rpt w]
foreach corner $signoff_corners {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count $signoff_max_paths -endpoint_path_count 1 \
      -slack_max 0 -sort_by_slack]
    foreach path $paths {
      puts $report [format "path %s %s %.4f %d %s %s" $corner $check \
        [get_property $path slack] [signoff_depth $path] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}
puts $report "end"
close $report
