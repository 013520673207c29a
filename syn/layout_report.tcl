source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "layout corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# CLOCKS AND THEIR CONSTRAINTS
puts "layout constraints $::env(SDC_FILE)"
foreach clock [all_clocks] {
  puts [format "layout clock %s period %.3f" [get_name $clock] [get_property $clock period]]
}

# CONSTRAINT CHECKS
# Each check runs alone, so that every count belongs to one check. Any other output is printed as
# unread in place of the count, because it may stand for a finding.
foreach check {unconstrained_endpoints no_clock loops generated_clocks clock_gating} {
  sta::with_output_to_variable text { check_setup -$check }
  set count 0
  set unread {}
  foreach line [split $text "\n"] {
    if {[regexp {^Warning: There (?:is|are) (\d+) } $line -> number]} {
      incr count $number
    } elseif {[string trim $line] ne ""} {
      lappend unread [string trim $line]
    }
  }
  if {[llength $unread] > 0} {
    puts "layout check $check unread: [join $unread { | }]"
  } else {
    puts "layout check $check $count"
  }
}

# PORT DELAYS
# The constraints that the timing holds are written out and read back in a bare interpreter, which
# notes the clocked delays of each port by limit and edge. Every input other than a clock source needs
# an input delay and every output an output delay, each for min and max and for both edges. A delay on
# a pin or without a clock counts for no port. Unlike check_setup, this also counts the ports that are
# held constant.
proc note_port_delay {kind args} {
  global port_delays
  set edges {}
  set limits {}
  set clocked 0
  set operands {}
  for {set index 0} {$index < [llength $args]} {incr index} {
    set word [lindex $args $index]
    switch -- $word {
      -rise - -fall { lappend edges [string range $word 1 end] }
      -min - -max { lappend limits [string range $word 1 end] }
      -clock { incr index; set clocked [expr {[lindex $args $index] ne ""}] }
      -reference_pin { incr index }
      default {
        if {![string match -* $word] || [string is double -strict $word]} {
          lappend operands $word
        }
      }
    }
  }
  if {!$clocked || [llength $operands] != 2} {
    return
  }
  if {[llength $edges] == 0} {
    set edges {rise fall}
  }
  if {[llength $limits] == 0} {
    set limits {min max}
  }
  foreach port [lindex $operands 1] {
    foreach limit $limits {
      foreach edge $edges {
        set port_delays($kind,$port,$limit,$edge) 1
      }
    }
  }
}

proc object_names {args} {
  return [lindex $args end]
}

set written_constraints [file join $::env(REPORTS_DIR) layout_report.sdc]
write_sdc $written_constraints
array set port_delays {}
set reader [interp create -safe]
$reader eval {proc unknown {args} {}}
$reader alias set_input_delay note_port_delay input
$reader alias set_output_delay note_port_delay output
$reader alias get_ports object_names
$reader alias get_clocks object_names
set handle [open $written_constraints]
$reader eval [read $handle]
close $handle
interp delete $reader

set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
set needs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni $clock_sources} {
    lappend needs [list input [get_full_name $port]]
  }
}
foreach port [all_outputs] {
  lappend needs [list output [get_full_name $port]]
}
set lacking {}
foreach need $needs {
  lassign $need kind name
  foreach limit {min max} {
    foreach edge {rise fall} {
      if {![info exists port_delays($kind,$name,$limit,$edge)]} {
        lappend lacking "$kind $name $limit $edge"
      }
    }
  }
}
set lacking_ports [lsort -unique [lmap entry $lacking {lrange $entry 0 1}]]
foreach entry [lrange $lacking 0 19] {
  puts "port delay missing: $entry"
}
puts "layout ports [llength $needs] lacking delays [llength $lacking_ports]"

# CLOCK TREE
foreach corner $::env(CORNERS) {
  puts "clock tree at corner $corner"
  if {[catch {report_clock_latency -clock clk -corner $corner -digits 1} message]} {
    puts "clock tree not reported: $message"
  }
}

# ROUTING
# A net with two or more pins and no wire in the database was left unrouted.
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "layout nets $signal_nets unrouted $unrouted"

# CELLS AND AREA
# Fill, tap and decap cells are left out of the count and the area.
set cells 0
set area 0.0
set units [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}
      || [string match DECAP* [$master getName]] || [string match TAPCELL* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $units / $units}]
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $units / $units}]
puts [format "layout cells %d area %.1f die %.1f" $cells $area $die_area]
