# Port budgets of one instance from the slow-corner timing of a larger netlist (no placement, ideal clock)
foreach lib $::env(KD_LIBS) { read_liberty $lib }
read_verilog $::env(KD_NETLIST)
link_design $::env(KD_TOP)
read_sdc $::env(KD_ROOT)/syn/constraint.sdc

set period [get_property [get_clocks core_clock] period]
set uncertainty 50.0  ;# setup uncertainty of constraint.sdc

# Arrival at the hierarchical pin: the last point of the path before it enters the instance (inputs), or the
# last point inside it before it leaves (outputs)
proc pin_time {path_end inside} {
  global prefix
  set time ""
  foreach point [get_property $path_end points] {
    set name [get_full_name [get_property $point pin]]
    set in [expr {[string first $prefix $name] == 0}]
    if {$in == $inside} {
      set time [get_property $point arrival]
    } elseif {$time ne ""} {
      break
    }
  }
  return $time
}

foreach inst $::env(KD_INST) {
  puts "instance $inst"
  set prefix "$inst/"
  set buses {}
  foreach pin [get_pins [string map {[ \\[ ] \\]} $prefix]*] {
    set port [string range [get_full_name $pin] [string length $prefix] end]
    regsub {\[[0-9]+\]$} $port {} bus
    dict lappend buses $bus $pin
  }

  dict for {bus pins} $buses {
    set direction [get_property [lindex $pins 0] direction]
    if {$bus eq "i_clk"} { continue }
    set paths [find_timing_paths -through $pins -path_delay max -group_path_count 50 -endpoint_path_count 5]
    if {[llength $paths] == 0} {
      puts [format "budget %-6s %-28s unconstrained" $direction $bus]
      continue
    }
    if {$direction eq "input"} {
      set worst 0.0
      foreach path_end $paths {
        set time [pin_time $path_end 0]
        if {$time ne "" && $time > $worst} { set worst $time }
      }
      puts [format "budget input  %-28s arrival %7.1f" $bus $worst]
    } else {
      set least ""
      foreach path_end $paths {
        set time [pin_time $path_end 1]
        if {$time eq ""} { continue }
        set required [expr {$time + [get_property $path_end slack]}]
        if {$least eq "" || $required < $least} { set least $required }
      }
      puts [format "budget output %-28s delay   %7.1f" $bus [expr {$period - $uncertainty - $least}]]
    }
  }
}
