# PORT TO PORT PATHS
# Every ready is a bank grant formed from the valid, address and write mask of every port in the same
# cycle, so these ports are kept in one group, which the pin placer puts in one place. Left to itself
# the placer spread them over the bottom edge, 580 um apart, and buffers and wires took 730 ps of the
# path from vpu_rd.req_wmask to dma_wr0.req_ready.
source [file join [file dirname [info script]] port_path_pins.tcl]

# CLOCK
# The clock enters at the middle of the bottom edge, in the band of logic, so that the tree starts
# in the middle of its sinks. Left to itself the pin placer put it near the bottom left corner.
set die [[ord::get_db_block] getDieArea]
set units [[ord::get_db_block] getDbUnitsPerMicron]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $units}]
set span [format "bottom:%.1f-%.1f" [expr {$middle - 5}] [expr {$middle + 5}]]
set_io_pin_constraint -pin_names clk -region $span
