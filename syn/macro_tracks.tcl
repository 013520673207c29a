proc track_pattern {block layer_name axis} {
  set grid [$block findTrackGrid [[ord::get_db_tech] findLayer $layer_name]]
  if {$axis eq "x"} {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

proc shift_to_track {value origin pitch} {
  set offset [expr {($value - $origin) % $pitch}]
  if {$offset > $pitch / 2} {
    return [expr {$pitch - $offset}]
  }
  return [expr {-$offset}]
}

# PIN TRACKS
# Every macro is moved by less than one track pitch, so that the edge that carries its pins lies on an
# M5 track and its pin centers lie on M4 tracks. The pins of fakeregfile_128x64 end 24 nm from the
# macro's own M4 power straps, and a pin via off that edge breaks M4 spacing to them.
set block [ord::get_db_block]
lassign [track_pattern $block M5 x] m5_origin m5_pitch
lassign [track_pattern $block M4 y] m4_origin m4_pitch
set units [$block getDbUnitsPerMicron]
set m5_layer [[ord::get_db_tech] findLayer M5]
if {[info exists ::env(MACRO_PIN_KEEPOUT)]} {
  set keepout [expr {round($::env(MACRO_PIN_KEEPOUT) * $units)}]
} else {
  set keepout 0
}

foreach inst [$block getInsts] {
  if {![$inst isBlock]} {
    continue
  }

  # PIN EDGE
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }
  set box [$inst getBBox]
  set pin_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  if {abs($pin_x - [$box xMin]) < abs($pin_x - [$box xMax])} {
    set edge [$box xMin]
  } else {
    set edge [$box xMax]
  }

  # MOVE
  set dx [shift_to_track $edge $m5_origin $m5_pitch]
  set dy [shift_to_track $pin_y $m4_origin $m4_pitch]
  if {$dx != 0 || $dy != 0} {
    lassign [$inst getOrigin] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setOrigin [expr {$x + $dx}] [expr {$y + $dy}]
    $inst setPlacementStatus $status
    puts "macro [$inst getName] moved by $dx $dy"
  }

  # PIN KEEPOUT
  # Where MACRO_PIN_KEEPOUT is set, M5 is blocked along the pin edge, so that every pin is reached by an
  # M4 wire from outside. Vias dropped straight onto pins 144 nm apart all land on the one M5 track at
  # the edge and broke its end-of-line rules.
  if {$keepout == 0} {
    continue
  }
  set pin_low ""
  set pin_high ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin_box [$iterm getBBox]
    if {$pin_low eq "" || [$pin_box yMin] < $pin_low} {
      set pin_low [$pin_box yMin]
    }
    if {$pin_high eq "" || [$pin_box yMax] > $pin_high} {
      set pin_high [$pin_box yMax]
    }
  }
  set edge [expr {$edge + $dx}]
  odb::dbObstruction_create $block $m5_layer [expr {$edge - $keepout}] [expr {$pin_low - $keepout}] \
    [expr {$edge + $keepout}] [expr {$pin_high + $keepout}]
}
