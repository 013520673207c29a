set columns 8
set channel $::env(JNP_PE_CHANNEL)  ;# um between PEs and at the core edge

proc to_dbu {block microns} {
  return [expr {round($microns * [$block getDbUnitsPerMicron])}]
}

proc pe_index {name} {
  if {![regexp {g_pe\[(\d+)\]} $name -> index]} {
    error "pe array macros: no PE index in $name"
  }
  return $index
}

# PES BY INDEX
set block [ord::get_db_block]
set pes {}
foreach inst [$block getInsts] {
  if {![$inst isBlock]} {
    continue
  }
  set master [[$inst getMaster] getName]
  if {$master ne "jnp_pe"} {
    error "pe array macros: no place for $master"
  }
  lappend pes [list [pe_index [string map {\\ ""} [$inst getName]]] $inst]
}
if {[llength $pes] != $columns * $columns} {
  error "pe array macros: [llength $pes] PEs instead of [expr {$columns * $columns}]"
}
set pes [lsort -integer -index 0 $pes]

# GRID
# Origins are rounded down to whole rows and to the M5 pitch from the core edge, and
# syn/macro_tracks.tcl puts the pins on their tracks afterwards.
set core [$block getCoreArea]
set master [[lindex $pes 0 1] getMaster]
set width [$master getWidth]
set height [$master getHeight]
set gap [to_dbu $block $channel]
set row_height [[lindex [$block getRows] 0] getSite]
set row_height [$row_height getHeight]
set x_step [to_dbu $block 0.432]
foreach entry $pes {
  lassign $entry index inst
  set column [expr {$index % $columns}]
  set row [expr {$index / $columns}]
  set x [expr {[$core xMin] + $gap + $column * ($width + $gap)}]
  set y [expr {[$core yMin] + $gap + $row * ($height + $gap)}]
  set x [expr {[$core xMin] + (($x - [$core xMin]) / $x_step) * $x_step}]
  set y [expr {[$core yMin] + (($y - [$core yMin]) / $row_height) * $row_height}]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
}
puts "pe array macros: placed [llength $pes] PEs, [expr {$width / 1000.0}] by [expr {$height / 1000.0}] um"
