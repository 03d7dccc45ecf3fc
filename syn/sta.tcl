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

# Endpoints are grouped by the instances under STA_SCOPE, which is u_top. for
# the whole design and empty for a unit synthesized alone
set scope [expr {[info exists ::env(STA_SCOPE)] ? $::env(STA_SCOPE) : ""}]
set units {}
foreach cell [get_cells *] {
  # Flattened names can carry escaped dots, which are dropped for matching
  set name [string map {"\\" ""} [get_full_name $cell]]
  if {[string range $name 0 [string length $scope]-1] eq $scope &&
      [regexp {^(u_[A-Za-z0-9_]+)\.} [string range $name [string length $scope] end] -> unit]} {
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
# Reports
# =============================================================================

puts "Cells            [llength [get_cells *]]"
puts "Sequential cells [llength [all_registers -cells]]"
puts "Macros           [llength [get_cells -filter {ref_name =~ fake*}]]"
puts ""

check_setup -verbose
puts ""

report_worst_slack -max -digits 1
report_wns -digits 1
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

# Worst paths of every group
foreach group $groups {
  puts "Worst paths of $group"
  report_checks -path_delay max -path_group $group -group_path_count 3 \
      -endpoint_path_count 1 -format end -digits 1
  report_checks -path_delay max -path_group $group -group_path_count 1 \
      -format full -fields {fanout} -digits 1
}
