# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

# Inputs come from the environment so that the script holds no path
foreach name {STA_LIBS STA_NETLIST STA_TOP STA_SDC} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta.tcl: $name is not set"
    exit 1
  }
}

# =============================================================================
# Design
# =============================================================================

# ASAP7 Liberty files carry timing groups on output pins, which are ignored
suppress_msg 1212

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
if {![link_design $::env(STA_TOP)]} {
  puts stderr "sta.tcl: link of $::env(STA_TOP) failed"
  exit 1
}
read_sdc $::env(STA_SDC)

# Data pins only. The reset tree is unbuffered before placement, so its
# recovery and removal checks would only measure the missing buffers.
set sta_recovery_removal_checks_enabled 0

# =============================================================================
# Unit path groups
# =============================================================================

# A flat netlist names a cell u_top.u_rdo.x and a hierarchical one
# u_top/u_rdo/x, so both are matched with the dots of the first form.
proc plain_name {object} {
  return [string map {"\\" "" "/" "."} [get_full_name $object]]
}

# Endpoints are grouped by the instance under STA_SCOPE that holds them.
# STA_SCOPE is u_top. for the whole design and empty for a unit alone.
set scope  [expr {[info exists ::env(STA_SCOPE)] ? $::env(STA_SCOPE) : ""}]
set leaves [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set macros [get_cells -hierarchical -filter "ref_name =~ fake*" *]
set flops  [all_registers -cells]
set units  {}
foreach cell [concat $flops $macros] {
  set name [plain_name $cell]
  # Generate blocks around an instance are kept without their index, so the
  # four tiles of a unit share one group
  if {[string equal -length [string length $scope] $scope $name] &&
      [regexp {^(([A-Za-z0-9_]+\[[0-9]+\]\.)*u_[A-Za-z0-9_]+)\.} \
           [string range $name [string length $scope] end] -> unit]} {
    regsub -all {\[[0-9]+\]} $unit "" unit
    if {![info exists unit_cells($unit)]} {
      lappend units $unit
      set unit_cells($unit) {}
    }
    lappend unit_cells($unit) $cell
  }
}
set units [lsort $units]
if {$scope ne "" && [llength $units] == 0} {
  puts stderr "sta.tcl: no unit instance found under $scope"
  exit 1
}
foreach unit $units {
  group_path -name $unit -to $unit_cells($unit)
}
group_path -name ports -to [all_outputs]

# =============================================================================
# Size
# =============================================================================

# A black box of a part run has no Liberty cell, so it is counted apart
set area 0.0
set black_boxes 0
foreach cell $leaves {
  set lib_cell [get_lib_cells -quiet -of_objects $cell]
  if {$lib_cell eq "" || $lib_cell eq "NULL"} {
    incr black_boxes
    continue
  }
  set area [expr {$area + [get_property $lib_cell area]}]
}
set flop_count 0
foreach cell $flops {
  if {![string match fake* [get_property $cell ref_name]]} {
    incr flop_count
  }
}

puts [format "Cells            %d" [expr {[llength $leaves] - $black_boxes}]]
puts [format "Black boxes      %d" $black_boxes]
puts [format "Area             %.0f um2" $area]
puts [format "Flops            %d" $flop_count]
puts [format "Macros           %d" [llength $macros]]
puts ""

check_setup -verbose
puts ""

# =============================================================================
# Slack
# =============================================================================

report_worst_slack -max -digits 1
report_tns -digits 1
puts ""

# Slack per group over every failing endpoint. Flops of the top itself stay
# in the clock's default group.
set groups [concat $units ports clk_i]
puts [format "%-14s %10s %14s %10s" group "WNS (ps)" "TNS (ps)" failing]
foreach group $groups {
  set ends [find_timing_paths -path_delay max -path_group $group \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0.0]
  set tns 0.0
  foreach path_end $ends {
    set tns [expr {$tns + [$path_end slack]}]
  }
  set worst [find_timing_paths -path_delay max -path_group $group \
      -group_path_count 1 -endpoint_path_count 1]
  if {[llength $worst] == 0} {
    set wns "-"
  } else {
    set wns [format "%.1f" [sta::time_sta_ui [[lindex $worst 0] slack]]]
  }
  puts [format "%-14s %10s %14.1f %10d" $group $wns [sta::time_sta_ui $tns] [llength $ends]]
}
puts ""

# =============================================================================
# Worst paths
# =============================================================================

# Logic depth counts the cells between the launching flop or port and the
# capturing one. Pins of a path run from its end back to its clock, and a
# flop is named by its register without the cell suffix and pin.
proc point_name {pin} {
  regsub {\$_[A-Za-z0-9_]+_\.[A-Z]+$} [plain_name $pin] "" name
  return $name
}

proc is_clock_pin {pin} {
  # The is_clock property of a port crashes this OpenSTA, so ports are
  # looked up among the clock sources instead
  if {[sta::Pin_is_top_level_port $pin]} {
    return [expr {[lsearch -exact $::clock_ports [get_full_name $pin]] >= 0}]
  }
  return [get_property $pin is_clock]
}

proc path_line {path_end} {
  set pins [[$path_end path] pins]
  while {[llength $pins] > 1 && [is_clock_pin [lindex $pins end]]} {
    set pins [lrange $pins 0 end-1]
  }
  set start [lindex $pins end]
  set depth 0
  foreach pin [lrange $pins 1 end-1] {
    if {[get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  return [format "Path %8.1f ps  depth %3d  %s -> %s" [sta::time_sta_ui [$path_end slack]] \
      $depth [point_name $start] [point_name [lindex $pins 0]]]
}

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}

# Three worst endpoints of the whole netlist, then of every group
foreach path_end [find_timing_paths -path_delay max -group_path_count 3 \
    -endpoint_path_count 1 -sort_by_slack] {
  puts [path_line $path_end]
}
puts ""

foreach group $groups {
  puts "Worst paths of $group"
  foreach path_end [find_timing_paths -path_delay max -path_group $group \
      -group_path_count 3 -endpoint_path_count 1] {
    puts [path_line $path_end]
  }
  report_checks -path_delay max -path_group $group -group_path_count 1 \
      -format full -fields {fanout} -digits 1
}
