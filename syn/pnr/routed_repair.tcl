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

# the final report's timing, with the preset and clear arcs
source [file join [file dirname [info script]] reset_arcs.tcl]

# Nets that the router led round crowded places can break the slew limit
# although the global routes met it. They are buffered or sized on extracted
# wires, and only the nets that this touched are routed again.
#
# Hold is repaired here too, because extraction can put paths from macro
# outputs more than the global route's hold margin below its estimate.
set routed_hold_margin 10
for {set round 1} {$round <= 3} {incr round} {
  time_routed_wires
  set violations [limit_violations]
  set hold_slack [worst_slack -min]
  puts "routed repair round $round: $violations limit violations, worst hold slack $hold_slack"
  if {$violations == 0 && $hold_slack >= 0} {
    break
  }

  global_route -start_incremental
  if {$violations > 0} {
    report_check_types -max_slew -max_capacitance -max_fanout -violators
    repair_design -slew_margin 10 -cap_margin 10 -verbose
  }
  if {$hold_slack < 0} {
    repair_timing -hold -hold_margin $routed_hold_margin -verbose
  }
  detailed_placement
  global_route -end_incremental

  # options of the step's own route
  detailed_route {*}$::all_args
}
