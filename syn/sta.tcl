# Slow-corner timing of a synthesized netlist (no placement, ideal clock)
foreach lib $::env(KD_LIBS) { read_liberty $lib }
read_verilog $::env(KD_NETLIST)
link_design $::env(KD_TOP)
read_sdc $::env(KD_ROOT)/syn/constraint.sdc

# SIZE
set area 0.0
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    set area [expr {$area + [get_property [get_property $cell liberty_cell] area]}]
  }
}

# WORST PATHS
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1
puts "worst paths (slack ps, levels, start, end)"
foreach path_end [find_timing_paths -path_delay max -group_path_count 5 -endpoint_path_count 1] {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {$pin ne $start && $pin ne $end && ![get_property $pin is_port]} {
      set cell [get_full_name [get_cells -of_objects $pin]]
      if {[lsearch -exact $cells $cell] < 0} { lappend cells $cell }
    }
  }
  # The launching register counts as no level
  set levels [llength $cells]
  if {![get_property $start is_port]} { incr levels -1 }
  puts [format "path %8.1f %3d %s %s" [get_property $path_end slack] $levels \
    [get_full_name $start] [get_full_name $end]]
}

# WORST SLACK PER INSTANCE
# Endpoints are grouped by the first instance below the top. A flattened unit keeps it as the first part
# of its dotted cell names, so its own registers count with it.
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set path [split [get_full_name $pin] /]
  set first [lindex $path 0]
  set dot [string first . $first]
  if {$dot > 0} {
    set inst [string range $first 0 [expr {$dot - 1}]]
  } elseif {[llength $path] > 2} {
    set inst $first
  } else {
    set inst "(top)"
  }
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack]} { continue }
  if {![info exists worst($inst)] || $slack < $worst($inst)} { set worst($inst) $slack }
}
foreach inst [lsort [array names worst]] { puts [format "instance %8.1f %s" $worst($inst) $inst] }

puts "cells [sta::network_leaf_instance_count]"
puts [format "area %.1f um2" $area]
puts "worst slack max [sta::format_time [sta::worst_slack_cmd max] 1] ps"
puts "worst slack min [sta::format_time [sta::worst_slack_cmd min] 1] ps"
