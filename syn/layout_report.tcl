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

# WRITTEN CONSTRAINTS
# The constraints that the timing holds are written out and read back in a bare interpreter, which
# notes the port delays, the timing exceptions, and the uncertainty, latency and kind of each clock.
# Every other command of the file is read as nothing.

# Port delays by port, limit and edge
# Every input other than a clock source needs an input delay and every output an output delay, each for
# min and max and for both edges. A delay on a pin or without a clock counts for no port. Unlike
# check_setup, this also counts the ports that are held constant.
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

# Timing exceptions
# Every command that removes a check, relaxes it, or holds a net or a clock sense is an exception.
set exception_commands {
  set_false_path set_multicycle_path set_max_delay set_min_delay set_disable_timing set_case_analysis
  set_logic_zero set_logic_one set_logic_dc set_clock_groups set_sense set_clock_sense
}

proc note_exception {command args} {
  global exceptions
  lappend exceptions $command
}

# Clock uncertainty, latency and generated clocks
# Uncertainty and latency are noted by clock and kind. A value set on a pin, a port or a pair of clocks
# replaces the clock's own value on some paths, so it counts as an override, as does a command of a
# form that the reader does not know.
proc split_words {words valued} {
  set flags {}
  set options {}
  set operands {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[string match -* $word] && ![string is double -strict $word]} {
      if {$word in $valued} {
        incr index
        lappend options $word [lindex $words $index]
      } else {
        lappend flags $word
      }
    } else {
      lappend operands $word
    }
  }
  return [list $flags $options $operands]
}

proc note_clock_value {command allowed valued kinds_of args} {
  global clock_values overrides clock_names
  lassign [split_words $args $valued] flags options operands
  set known [expr {[llength $options] == 0 && [llength $operands] == 2
                   && [string is double -strict [lindex $operands 0]]
                   && [llength [lindex $operands 1]] > 0}]
  foreach flag $flags {
    if {$flag ni $allowed} {
      set known 0
    }
  }
  if {$known} {
    foreach object [lindex $operands 1] {
      if {$object ni $clock_names} {
        set known 0
      }
    }
  }
  if {!$known} {
    lappend overrides [concat $command $args]
    return
  }
  foreach clock [lindex $operands 1] {
    foreach kind [$kinds_of $flags] {
      lappend clock_values($clock,$kind) [lindex $operands 0]
    }
  }
}

proc uncertainty_kinds {flags} {
  set kinds [lmap flag $flags {string range $flag 1 end}]
  return [expr {[llength $kinds] > 0 ? $kinds : {setup hold}}]
}

proc latency_kinds {flags} {
  return [expr {"-source" in $flags ? "source" : "network"}]
}

proc note_generated {args} {
  global generated
  set valued {-name -source -master_clock -divide_by -multiply_by -duty_cycle -edges -edge_shift -comment}
  lassign [split_words $args $valued] flags options operands
  set name [expr {[dict exists $options -name] ? [dict get $options -name] : "unnamed"}]
  set described {}
  foreach option [lsort [dict keys $options]] {
    if {$option ne "-name"} {
      lappend described $option [dict get $options $option]
    }
  }
  lappend described {*}[lsort $flags]
  lappend generated [list $name $described]
}

proc object_names {args} {
  return [lindex $args end]
}

set written_constraints [file join $::env(REPORTS_DIR) layout_report.sdc]
write_sdc $written_constraints
array set port_delays {}
array set clock_values {}
set exceptions {}
set overrides {}
set generated {}
set clock_names [lmap clock [all_clocks] {get_name $clock}]
set reader [interp create -safe]
$reader eval {proc unknown {args} {}}
$reader alias set_input_delay note_port_delay input
$reader alias set_output_delay note_port_delay output
foreach command $exception_commands {
  $reader alias $command note_exception $command
}
$reader alias set_clock_uncertainty note_clock_value set_clock_uncertainty {-setup -hold} \
  {-from -to -rise_from -rise_to -fall_from -fall_to} uncertainty_kinds
$reader alias set_clock_latency note_clock_value set_clock_latency \
  {-source -rise -fall -min -max -early -late} {-clock} latency_kinds
$reader alias create_generated_clock note_generated
$reader alias get_ports object_names
$reader alias get_clocks object_names
set handle [open $written_constraints]
$reader eval [read $handle]
close $handle
interp delete $reader

# PORT DELAYS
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

# TIMING EXCEPTIONS
foreach command [lrange $exceptions 0 19] {
  puts "timing exception: $command"
}
puts "layout exceptions [llength $exceptions]"

# CLOCK UNCERTAINTY AND LATENCY
# Each clock gets its lowest setup and hold uncertainty, and the lowest and highest source and network
# latency, or none where the constraints set no value.
proc lowest {key} {
  global clock_values
  if {![info exists clock_values($key)]} {
    return none
  }
  return [tcl::mathfunc::min {*}$clock_values($key)]
}

proc value_range {key} {
  global clock_values
  if {![info exists clock_values($key)]} {
    return "none none"
  }
  return "[tcl::mathfunc::min {*}$clock_values($key)] [tcl::mathfunc::max {*}$clock_values($key)]"
}

foreach clock $clock_names {
  puts "layout uncertainty $clock setup [lowest $clock,setup] hold [lowest $clock,hold]"
  puts "layout latency $clock source [value_range $clock,source] network [value_range $clock,network]"
}
foreach clock $generated {
  puts "layout generated [lindex $clock 0] [lindex $clock 1]"
}
foreach command [lrange $overrides 0 19] {
  puts "clock override: $command"
}
puts "layout clock overrides [llength $overrides]"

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
