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
# so 70% of the cycle is left to the logic between a port and a flop.
set port_delay [expr {0.3 * $clk_period}]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]

set_input_delay  $port_delay -clock clk_i $data_inputs
set_output_delay $port_delay -clock clk_i [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# =============================================================================
# Reset
# =============================================================================

# rst_ni is asynchronous. It only feeds the reset synchronizer inside the
# top, which releases the internal reset on a clock edge, so no timed path
# starts at this port.
set_false_path -from [get_ports rst_ni]
