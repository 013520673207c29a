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
