# PORT TO PORT PATHS
# An input that reaches an output without a register leaves that path 450 ps between the two port
# delays, so every port on such a path is kept in one group, which the pin placer puts in one place.
# Left to itself the placer put row_in.meta[15] and row_in.ready on opposite edges of the die.
set group {}
foreach output [all_outputs] {
  set inputs {}
  foreach pin [get_fanin -to $output -startpoints_only] {
    set name [get_full_name $pin]
    if {[string first / $name] < 0 && $name ne "clk"} {
      lappend inputs $name
    }
  }
  if {[llength $inputs] > 0} {
    lappend group [get_full_name $output] {*}$inputs
  }
}
set group [lsort -unique $group]
if {[llength $group] > 0} {
  set_io_pin_constraint -group -order -pin_names $group
}
puts "port path pins: [llength $group] ports in one group"
