# Slow-corner timing of a synthesized netlist (no placement, ideal clock)
foreach lib $::env(KD_LIBS) { read_liberty $lib }
read_verilog $::env(KD_NETLIST)
link_design $::env(KD_TOP)
read_sdc $::env(KD_ROOT)/syn/constraint.sdc
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 1
puts "cells [llength [get_cells -hierarchical *]]"
puts "worst slack max [sta::format_time [sta::worst_slack_cmd max] 1] ps"
puts "worst slack min [sta::format_time [sta::worst_slack_cmd min] 1] ps"
