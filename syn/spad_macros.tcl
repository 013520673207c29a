set back_gap 0.2  ;# um between the two macros of a pair
set clock_channel 10.0  ;# um between the two rows
set edge_gap 0.5  ;# um from the core edge, which the move onto the tracks may take back
set minimum_channel 3.0  ;# um between pairs

proc to_dbu {block microns} {
  return [expr {round($microns * [$block getDbUnitsPerMicron])}]
}

# MACROS BY BANK
# The four tiles of a bank stand side by side, banks 0 to 7 in the lower row and 8 to 15 in the upper.
set block [ord::get_db_block]
set tiles {}
foreach inst [$block getInsts] {
  if {![$inst isBlock]} {
    continue
  }
  set name [string map {\\ ""} [$inst getName]]
  if {![regexp {g_bank\[(\d+)\].*g_tile\[(\d+)\]} $name -> bank tile]} {
    error "spad macros: no bank or tile index in $name"
  }
  lappend tiles [list $bank $tile $inst]
}
set tiles [lsort -integer -index 1 $tiles]
set tiles [lsort -integer -index 0 $tiles]
set row_size [expr {[llength $tiles] / 2}]
if {$row_size % 2 != 0} {
  error "spad macros: [llength $tiles] macros do not make two rows of pairs"
}

# ROWS AND PAIRS
# The logic takes a band along the bottom edge, next to the ports, and the macros stand in two rows
# above it. Both rows are mirrored, so that the clock pin, which sits at the top of the pin edge of a
# fakeram7_2048x39, faces down: the lower row toward the band and the upper row toward a channel of
# rows between the two, where the tree can put its buffers. The macro placer had stacked the macros
# without channels, and the clock nets to the far rows ran for hundreds of um with slews of 1.3 ns, so
# the whole tree was built to their delay. Macros stand in pairs back to back with the pins outward,
# and every channel between pairs carries the pins of two macros.
set core [$block getCoreArea]
set master [[lindex $tiles 0 2] getMaster]
set width [$master getWidth]
set height [$master getHeight]
set back [to_dbu $block $back_gap]
set edge [to_dbu $block $edge_gap]
set gap [to_dbu $block $clock_channel]
set pair_width [expr {2 * $width + $back}]
set pair_count [expr {$row_size / 2}]
set channel [expr {([$core dx] - $pair_count * $pair_width) / ($pair_count + 1)}]
if {$channel < [to_dbu $block $minimum_channel]} {
  error "spad macros: channels of [expr {$channel / double([$block getDbUnitsPerMicron])}] um"
}
set upper_y [expr {[$core yMax] - $edge - $height}]
set lower_y [expr {$upper_y - $gap - $height}]
set band [expr {$lower_y - [$core yMin]}]
if {$band <= 0} {
  error "spad macros: two rows do not fit the core height"
}

set slot 0
foreach tile $tiles {
  set inst [lindex $tile 2]
  set column [expr {$slot % $row_size}]
  set pair [expr {$column / 2}]
  set x [expr {[$core xMin] + $channel + $pair * ($pair_width + $channel)}]
  if {$column % 2 == 1} {
    set x [expr {$x + $width + $back}]
  }
  set y [expr {$slot < $row_size ? $lower_y : $upper_y}]
  $inst setOrient [expr {$column % 2 == 0 ? "MX" : "R180"}]
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  incr slot
}
set microns [expr {double([$block getDbUnitsPerMicron])}]
puts [format "spad macros: two rows of %d pairs, channels of %.2f um, a band of %.2f um" $pair_count \
  [expr {$channel / $microns}] [expr {$band / $microns}]]
