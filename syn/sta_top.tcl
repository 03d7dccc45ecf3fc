# =============================================================================
# sta_top.tcl : whole-design timing from the unit netlists
# =============================================================================

# Inputs come from the environment: STA_LIBS, STA_NETLISTS (the top's own
# netlist first), STA_TOP, STA_SDC, STA_UNITS (instance names of the units
# in the top) and STA_RESET_NET (the synchronized reset).
foreach name {STA_LIBS STA_NETLISTS STA_TOP STA_SDC STA_UNITS STA_RESET_NET} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta_top.tcl: $name is not set"
    exit 1
  }
}

# =============================================================================
# Design
# =============================================================================

suppress_msg 1212

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(STA_NETLISTS) {
  read_verilog $netlist
}
if {![link_design $::env(STA_TOP)]} {
  puts stderr "sta_top.tcl: link of $::env(STA_TOP) failed"
  exit 1
}
read_sdc $::env(STA_SDC)

# The synchronized reset reaches every flop of the design unbuffered before
# placement, and this OpenSTA does not make a net ideal, so paths through it
# are left out here. They end at reset pins, timed only after placement, and
# at the port gating of the top, a flop and an AND gate deep.
set_false_path -through [get_nets $::env(STA_RESET_NET)]
set sta_recovery_removal_checks_enabled 0

# The false path leaves the slew of that net, tens of nanoseconds over
# thousands of reset pins, and the port gates pass it on to the outputs.
# The net's driver is given the maximum transition of the ASAP7 Liberty
# files (320 ps) instead, the worst slew of the buffered net after placement.
set reset_drivers {}
foreach pin [get_pins -of_objects [get_nets $::env(STA_RESET_NET)]] {
  if {[get_property $pin direction] eq "output" && ![get_property $pin is_hierarchical]} {
    lappend reset_drivers $pin
  }
}
if {[llength $reset_drivers] != 1} {
  puts stderr "sta_top.tcl: $::env(STA_RESET_NET) has [llength $reset_drivers] drivers, expected one"
  exit 1
}
set_assigned_transition 320 $reset_drivers

# Every unit must be linked to a netlist rather than left as an empty cell
foreach unit $::env(STA_UNITS) {
  set cell [get_cells -quiet $unit]
  if {[llength $cell] != 1 || ![get_property $cell is_hierarchical]} {
    puts stderr "sta_top.tcl: $unit is not a linked unit instance"
    exit 1
  }
}


# =============================================================================
# Slack
# =============================================================================

report_worst_slack -max -digits 1
report_tns -digits 1

# The unit of a pin is the unit instance that holds it, or top
proc pin_unit {pin} {
  set name [get_full_name $pin]
  foreach unit $::env(STA_UNITS) {
    if {[string equal -length [expr {[string length $unit] + 1}] "$unit/" $name]} {
      return $unit
    }
  }
  return top
}

proc is_clock_pin {pin} {
  if {[sta::Pin_is_top_level_port $pin]} {
    return [expr {[get_full_name $pin] eq "clk_i"}]
  }
  return [get_property $pin is_clock]
}

# Pins of a path run from its end back to its clock, and its units are
# listed from its start. A path end lives only until the next search, so
# each one is turned into text at once.
proc path_pins {path_end} {
  set pins [[$path_end path] pins]
  while {[llength $pins] > 1 && [is_clock_pin [lindex $pins end]]} {
    set pins [lrange $pins 0 end-1]
  }
  return $pins
}

proc path_units {pins} {
  set units {}
  foreach pin [lreverse $pins] {
    set unit [pin_unit $pin]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return $units
}

proc path_text {path_end} {
  set pins  [path_pins $path_end]
  set units [path_units $pins]
  set cross [expr {[llength $units] > 1 ? "crosses" : "inside"}]
  return [format "%9.1f ps  %-7s %-40s %s -> %s" \
      [sta::time_sta_ui [$path_end slack]] $cross [join $units " > "] \
      [get_full_name [lindex $pins end]] [get_full_name [lindex $pins 0]]]
}

proc path_line {index path_end} {
  return [format "%4d %s" $index [path_text $path_end]]
}

# =============================================================================
# Worst paths
# =============================================================================

puts "Ten worst endpoints"
set index 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 10 \
    -endpoint_path_count 1 -sort_by_slack] {
  puts [path_line [incr index] $path_end]
}

# Endpoints below the margin, counted by the unit that holds them
set margin [expr {[info exists ::env(STA_MARGIN)] ? $::env(STA_MARGIN) : 174}]
set limit  [expr {[info exists ::env(STA_PATH_LIMIT)] ? $::env(STA_PATH_LIMIT) : 5000}]
set below [dict create]
set ends [find_timing_paths -path_delay max -slack_max $margin \
    -group_path_count [expr {$limit * 20}] -endpoint_path_count 1]
foreach path_end $ends {
  set unit  [pin_unit [$path_end pin]]
  set slack [sta::time_sta_ui [$path_end slack]]
  if {![dict exists $below $unit]} {
    dict set below $unit [list 0 $slack]
  }
  lassign [dict get $below $unit] count worst
  dict set below $unit [list [incr count] [expr {min($worst, $slack)}]]
}
puts "Endpoints below +$margin ps by unit[expr {[llength $ends] >= $limit * 20 ? " (clipped)" : ""}]"
foreach unit [lsort [dict keys $below]] {
  lassign [dict get $below $unit] count worst
  puts [format "   %-40s %8d  worst %9.1f ps" $unit $count $worst]
}

# =============================================================================
# Paths through the unit boundaries
# =============================================================================

# A path that leaves one unit and enters another, or runs between a unit and
# the top, must meet STA_MARGIN (10 % of the period), because each unit was
# closed against port delays alone. One search per unit, the costly step of
# this script, gives the worst path through its boundary and every endpoint
# of such a path below the margin, which is listed once, worst first, with
# the units the path passes through.
puts "Worst path through each unit boundary"
set boundary {}
set seen [dict create]
set clipped {}
set index 0
foreach unit $::env(STA_UNITS) {
  set paths [find_timing_paths -path_delay max -through [get_pins $unit/*] \
      -group_path_count $limit -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    puts "     $unit: no constrained path"
    continue
  }
  puts [path_line [incr index] [lindex $paths 0]]
  if {[llength $paths] >= $limit && [sta::time_sta_ui [[lindex $paths end] slack]] < $margin} {
    lappend clipped $unit
  }
  foreach path_end $paths {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$slack >= $margin} {
      break
    }
    set pins [path_pins $path_end]
    set key  [get_full_name [lindex $pins 0]]
    if {[llength [path_units $pins]] < 2 || [dict exists $seen $key]} {
      continue
    }
    dict set seen $key 1
    lappend boundary [list $slack [path_text $path_end]]
  }
}

puts "Boundary paths below +$margin ps: [llength $boundary]"
set index 0
foreach entry [lsort -real -index 0 $boundary] {
  puts [format "%4d %s" [incr index] [lindex $entry 1]]
}
if {[llength $clipped] > 0} {
  puts "Boundary paths clipped at $limit endpoints per unit: [join $clipped " "]"
}

report_checks -path_delay max -group_path_count 1 -format full -digits 1
