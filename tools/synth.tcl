# ARGUMENTS
# The LEF files and the Liberty files come as one quoted list each, with the macros' Liberty last.
lassign $argv top file_list sdc_file out_dir threads memory_bits lef_files lib_files effort seed

# Expand a file list and the lists it names with -f.
proc list_sources {list_file} {
  set sources {}
  set channel [open $list_file r]
  set words [regsub -all -line {//.*$} [read $channel] {}]
  close $channel
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lappend sources {*}[list_sources [lindex $words $index]]
    } else {
      lappend sources $word
    }
  }
  return $sources
}

# synth_report.py finds each report between these markers.
proc section {name body} {
  puts "=== BEGIN $name"
  uplevel #0 $body
  puts "=== END $name"
}

# LIBRARIES
set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $lib_files
read_lef $lef_files

# DESIGN
# Every module keeps its cells while logic is still optimised across the borders, so the area can be
# counted by unit. The netlist is written flat, with the path of each cell in its name.
set_memory_limit $memory_bits
set_keep_hierarchy -all -across
read_rtl -top $top -ignore_assertions [list_sources $file_list]
read_sdc $sdc_file

# BUILD
synthesize -effort $effort -seed $seed
write_netlist -flat -paths $out_dir/$top.v

# REPORTS
section RESULTS {report_results}
section MACROS {
  set counts [dict create]
  foreach cell [get_cells -hierarchical -quiet -filter "is_macro==true"] {
    dict incr counts [get_property $cell ref_name]
  }
  dict for {name count} $counts {
    puts "macro $name $count"
  }
  puts "macros [dict size $counts]"
}
# Area by instance of the top, taken from the first part of each cell name.
section AREA {
  array set unit_cells {}
  array set unit_registers {}
  array set unit_macros {}
  array set unit_area {}
  foreach cell [get_cells -hierarchical -quiet -filter "is_hierarchical==false" *] {
    set name [get_property $cell full_name]
    set end [string first / $name]
    set dot [string first . $name]
    if {$end < 0 || ($dot >= 0 && $dot < $end)} {
      set end $dot
    }
    if {$end < 0} {
      set unit (top)
    } else {
      set unit [string range $name 0 [expr {$end - 1}]]
    }
    if {![info exists unit_cells($unit)]} {
      set unit_cells($unit) 0
      set unit_registers($unit) 0
      set unit_macros($unit) 0
      set unit_area($unit) 0.0
    }
    incr unit_cells($unit)
    if {[string match DFF* [get_property $cell ref_name]]} {
      incr unit_registers($unit)
    }
    if {[get_property $cell is_macro]} {
      incr unit_macros($unit)
    }
    set unit_area($unit) [expr {$unit_area($unit) + [get_property $cell area]}]
  }
  foreach unit [lsort [array names unit_cells]] {
    puts [format "unit %s %d %d %d %.1f" $unit $unit_cells($unit) $unit_registers($unit) \
      $unit_macros($unit) $unit_area($unit)]
  }
  puts "units [array size unit_cells]"
}
section WORST {report_checks -path_count 10 -format end -digits 1}
section VIOLATIONS {report_checks -path_count 1000000 -slack_max 0 -format end -digits 1}
