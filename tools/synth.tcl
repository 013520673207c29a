# ARGUMENTS
# The LEF files and the Liberty files come as one quoted list each, with the macros' Liberty last.
lassign $argv top file_list sdc_file out_dir threads memory_bits lef_files lib_files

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
set_memory_limit $memory_bits
read_rtl -top $top -ignore_assertions [list_sources $file_list]
read_sdc $sdc_file

# BUILD
synthesize
write_netlist $out_dir/$top.v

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
section WORST {report_checks -path_count 10 -format end -digits 1}
section VIOLATIONS {report_checks -path_count 1000000 -slack_max 0 -format end -digits 1}
