proc time_routed_wires {} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef_file $::env(RESULTS_DIR)/5_2_route_repair.spef
  write_spef $spef_file
  read_spef $spef_file
  file delete $spef_file
}

proc limit_violations {} {
  expr {[sta::max_slew_violation_count] + [sta::max_capacitance_violation_count]
    + [sta::max_fanout_violation_count]}
}

# Nets that the router led round crowded places can break the slew limit
# although the global routes met it. They are buffered or sized on extracted
# wires, and only the nets that this touched are routed again.
for {set round 1} {$round <= 3} {incr round} {
  time_routed_wires
  set violations [limit_violations]
  puts "routed repair round $round: $violations limit violations"
  if {$violations == 0} {
    break
  }
  report_check_types -max_slew -max_capacitance -max_fanout -violators

  global_route -start_incremental
  repair_design -slew_margin 10 -cap_margin 10 -verbose
  detailed_placement
  global_route -end_incremental

  # options of the step's own route
  detailed_route {*}$::all_args
}
