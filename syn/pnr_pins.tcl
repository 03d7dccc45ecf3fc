# =============================================================================
# pnr_pins.tcl : clock pin placement before the pin placer
# =============================================================================

# The clock pin is held to the middle tenth of the bottom edge, close to the
# root of the clock tree. Left to the pin placer it lands near a corner, and
# the longer root adds about 45 ps of insertion delay, which every hold check
# from an input port then has to make up with buffers.
set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]
set die    [$block getDieArea]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set span   [expr {[$die dx] / 20.0 / $dbu}]

set_io_pin_constraint -pin_names clk_i \
    -region [format "bottom:%.3f-%.3f" [expr {$middle - $span}] [expr {$middle + $span}]]
