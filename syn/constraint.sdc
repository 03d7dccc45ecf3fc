# =============================================================================
# constraint.sdc : clock and port constraints of the intra engine
# =============================================================================

# =============================================================================
# Clock
# =============================================================================

# 575 MHz in picoseconds. The flow reads clk_period from this line for ABC.
set clk_period 1739

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# =============================================================================
# Data ports
# =============================================================================

# The APB, AXI4 and AXI4-Stream neighbours are assumed to launch and capture
# in registers behind interconnect that uses 30% of the cycle on each side,
# so 70% of the cycle is left to the logic between a port and a flop. Their
# shortest paths are taken as 5% of the cycle, which sets the hold checks at
# the ports after placement.
set port_delay_max [expr {0.30 * $clk_period}]
set port_delay_min [expr {0.05 * $clk_period}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]

set_input_delay  -max $port_delay_max -clock clk_i $data_inputs
set_input_delay  -min $port_delay_min -clock clk_i $data_inputs
set_output_delay -max $port_delay_max -clock clk_i [all_outputs]
set_output_delay -min $port_delay_min -clock clk_i [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# =============================================================================
# Reset
# =============================================================================

# The top's rst_ni is asynchronous and only feeds its reset synchronizer,
# so no timed path starts there. A unit alone gets its reset from that
# synchronizer, released on a clock edge, so it is timed like a data input
# and its recovery and removal checks are kept.
set_input_delay -max $port_delay_max -clock clk_i [get_ports rst_ni]
set_input_delay -min $port_delay_min -clock clk_i [get_ports rst_ni]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_ni]
if {[string match dy_imd_* [current_design]]} {
  set_false_path -from [get_ports rst_ni]
}
