# =============================================================================
# pnr_corners.tcl : routed timing and size of a unit per corner
# =============================================================================

# Runs in the flow's environment (make run) after the finish step and
# writes REPORTS_DIR/7_corners.rpt, which pnr_report.sh reads.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/7_corners.rpt w]

# =============================================================================
# Slack per corner
# =============================================================================

# Worst slack, and the total negative slack and count of the endpoints below
# zero, over every endpoint of the corner. A search frees the path ends of
# the one before it, so each slack is read at once.
proc corner_slack {scene delay} {
  set worst [find_timing_paths -path_delay $delay -scenes $scene \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $worst] == 0} {
    return [list none 0.0 0]
  }
  set worst_slack [[lindex $worst 0] slack]

  set failing [find_timing_paths -path_delay $delay -scenes $scene \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0.0]
  set total 0.0
  set count 0
  foreach path_end $failing {
    if {[$path_end slack] < 0.0} {
      set total [expr {$total + [$path_end slack]}]
      incr count
    }
  }
  return [list [format %.1f [expr {$worst_slack * 1e12}]] \
      [format %.1f [expr {$total * 1e12}]] $count]
}

foreach corner $::env(CORNERS) {
  lassign [corner_slack $corner max] wns tns count
  puts $report [format "%-4s setup  WNS %10s ps  TNS %12s ps  failing %d" $corner $wns $tns $count]
  lassign [corner_slack $corner min] wns tns count
  puts $report [format "%-4s hold   WNS %10s ps  TNS %12s ps  failing %d" $corner $wns $tns $count]
}

# =============================================================================
# Size
# =============================================================================

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

set macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}

puts $report [format "core area %.1f um2" $core_area]
puts $report [format "macros %d" $macros]

# =============================================================================
# Routing
# =============================================================================

# A signal net with two or more pins and no wire is unrouted. The router's
# own check (design_is_routed) must agree.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

puts $report [format "unrouted nets %d" $unrouted]
puts $report [format "routed %s" [expr {[design_is_routed] ? "yes" : "no"}]]
close $report
