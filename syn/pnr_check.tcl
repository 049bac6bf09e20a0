# Sign-off checks on the routed layout: open nets and slack at every corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

# ROUTING
puts "check routed [expr {[design_is_routed -verbose] ? 1 : 0}]"

# PARASITICS
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    puts [format "check slack %s %s %.1f" $corner $check [worst_slack -$min_max -corner $corner]]
  }
}
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -fields {fanout} -digits 1
  report_checks -path_delay min -corner $corner -fields {fanout} -digits 1
}
