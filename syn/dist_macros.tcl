set stack_size 4  ;# macros stacked without a channel between them
set tiers 3  ;# stacks in one column
set stack_gap 1.0  ;# um between the macros of a stack
set back_gap 0.2  ;# um between the two columns of a pair
set minimum_channel 12.0  ;# um

# The core grid's M5 straps come in VDD and VSS pairs that span 0.24 to 0.552 um of every 5.4 um from
# the core edge, and run over the macros. Each pin edge is placed in the middle of the free space between
# two pairs, because a strap over the pins or next to them blocks the M5 tracks of their vias.
set strap_pitch 5.4
set strap_start 0.24
set strap_end 0.552

proc to_dbu {block microns} {
  return [expr {round($microns * [$block getDbUnitsPerMicron])}]
}

proc tile_index {name} {
  if {![regexp {g_tile\[(\d+)\]} $name -> index]} {
    error "dist macros: no tile index in $name"
  }
  return $index
}

proc place_column {block insts x orient tier_ys stack_size stack_gap} {
  set slot 0
  foreach inst $insts {
    set tier [expr {$slot / $stack_size}]
    set height [[$inst getMaster] getHeight]
    set y [expr {[lindex $tier_ys $tier] + ($slot % $stack_size) * ($height + $stack_gap)}]
    $inst setOrient $orient
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    incr slot
  }
}

# MACROS BY RAM
# The tiles of one RAM are kept together, and a RAM of several tile rows stacks the rows of each tile
# column, so that the read multiplexer of a column sits beside one stack.
set block [ord::get_db_block]
set rams [dict create]
set buffer_macros {}
foreach inst [$block getInsts] {
  if {![$inst isBlock]} {
    continue
  }
  set name [string map {\\ ""} [$inst getName]]
  set master [[$inst getMaster] getName]
  if {$master eq "fakeregfile_32x46"} {
    lappend buffer_macros [list [tile_index $name] $inst]
  } elseif {$master eq "fakeregfile_128x64"} {
    set ram [string range $name 0 [string first ".g_map" $name]]
    dict lappend rams $ram [list [tile_index $name] $inst]
  } else {
    error "dist macros: no place for $master"
  }
}

set ordered {}
foreach ram [lsort [dict keys $rams]] {
  set tiles [lsort -integer -index 0 [dict get $rams $ram]]
  set count [llength $tiles]
  set columns [expr {$count % $stack_size == 0 ? $count / $stack_size : $count}]
  set keyed {}
  foreach tile $tiles {
    lassign $tile index inst
    lappend keyed [list [expr {$index % $columns}] $index $inst]
  }
  foreach tile [lsort -integer -index 0 [lsort -integer -index 1 $keyed]] {
    lappend ordered [lindex $tile 2]
  }
}
set buffer_macros [lmap tile [lsort -integer -index 0 $buffer_macros] {lindex $tile 1}]

# COLUMNS AND PAIRS
# Columns are paired back to back with the pins outward, so that every channel carries the pins of
# at most two columns and no pin edge faces another macro.
set column_size [expr {$stack_size * $tiers}]
set column_count [expr {([llength $ordered] + $column_size - 1) / $column_size}]
set pair_count [expr {($column_count + 1) / 2}]

set core [$block getCoreArea]
set first [lindex $ordered 0]
set width [[$first getMaster] getWidth]
set height [[$first getMaster] getHeight]
set gap [to_dbu $block $stack_gap]
set back [to_dbu $block $back_gap]
set stack_height [expr {$stack_size * $height + ($stack_size - 1) * $gap}]

set buffer_width 0
if {[llength $buffer_macros] > 0} {
  set buffer_width [expr {[[[lindex $buffer_macros 0] getMaster] getWidth] + [to_dbu $block 1.0]}]
}
set channel [expr {([$core dx] - $pair_count * (2 * $width + $back) - $buffer_width) / ($pair_count + 1)}]
if {$channel < [to_dbu $block $minimum_channel]} {
  error "dist macros: channels of [expr {$channel / double([$block getDbUnitsPerMicron])}] um"
}

set tier_space [expr {([$core dy] - $tiers * $stack_height) / ($tiers + 1)}]
if {$tier_space < 0} {
  error "dist macros: $tiers tiers do not fit the core height"
}
set tier_ys {}
for {set tier 0} {$tier < $tiers} {incr tier} {
  lappend tier_ys [expr {[$core yMin] + $tier_space + $tier * ($stack_height + $tier_space)}]
}

# STRAP CLEARANCE
# The left pin edge of a pair goes where both of its pin edges sit as far from the straps as they can.
set pitch [to_dbu $block $strap_pitch]
set window_start [to_dbu $block $strap_end]
set window_end [expr {[to_dbu $block $strap_start] + $pitch}]
set pair_offset [expr {(2 * $width + $back) % $pitch}]
set pair_edge [expr {($window_start + $window_end - $pair_offset) / 2}]
set single_edge [expr {($window_start + $window_end) / 2}]

proc clear_of_straps {core x edge pitch} {
  set steps [expr {round(double($x - [$core xMin] - $edge) / $pitch)}]
  return [expr {[$core xMin] + $edge + $steps * $pitch}]
}

# PLACEMENT
for {set column 0} {$column < $column_count} {incr column} {
  set insts [lrange $ordered [expr {$column * $column_size}] [expr {($column + 1) * $column_size - 1}]]
  set pair [expr {$column / 2}]
  set x [expr {[$core xMin] + $channel + $pair * (2 * $width + $back + $channel)}]
  set x [clear_of_straps $core $x $pair_edge $pitch]
  if {$column % 2 == 0} {
    place_column $block $insts $x R0 $tier_ys $stack_size $gap
  } else {
    place_column $block $insts [expr {$x + $width + $back}] MY $tier_ys $stack_size $gap
  }
}

# ROW BUFFER
# The row buffer stands at the right edge with its pins toward the last channel.
if {[llength $buffer_macros] > 0} {
  set buffer_height [[[lindex $buffer_macros 0] getMaster] getHeight]
  set buffer_stack [expr {[llength $buffer_macros] * ($buffer_height + $gap) - $gap}]
  set x [clear_of_straps $core [expr {[$core xMax] - $buffer_width}] $single_edge $pitch]
  if {$x + $buffer_width > [$core xMax]} {
    set x [expr {$x - $pitch}]
  }
  set y [expr {[$core yMin] + ([$core dy] - $buffer_stack) / 2}]
  foreach inst $buffer_macros {
    $inst setOrient R0
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    set y [expr {$y + $buffer_height + $gap}]
  }
}
puts [format "dist macros: %d columns in %d pairs, channels of %.2f um" $column_count $pair_count \
  [expr {$channel / double([$block getDbUnitsPerMicron])}]]
