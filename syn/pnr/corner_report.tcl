set report_dir $::env(REPORTS_DIR)

# worst paths per corner without the preset and clear arcs, for comparison
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -endpoint_path_count 1 \
      -format json > $report_dir/6_paths_${corner}_${check}_no_clear_arcs.json
  }
}

# The core soft reset is asserted through the clear pins of its synchronizer and
# of the core registers, whose cleared outputs are sampled at the next edge. The
# timer follows no path through a preset or clear arc unless told to, so both
# switches are set here rather than left to the defaults.
set ::sta_recovery_removal_checks_enabled 1
set ::sta_preset_clear_arcs_enabled 1

# synchronized reset trees, from each synchronizer output to the asynchronous pins
set async_pin_names {RESETN SETN}
proc leaf_loads {net} {
  set loads {}
  set pins [$net connected_pin_iterator]
  while {[$pins has_next]} {
    set pin [$pins next]
    if {![$pin is_hierarchical] && [$pin is_load]} {
      lappend loads $pin
    }
  }
  $pins finish
  return $loads
}
proc reset_tree_drivers {pin async_pin_names} {
  set drivers {}
  foreach load [leaf_loads [get_nets -of_objects $pin]] {
    set cell [get_cells -of_objects $load]
    set inputs [get_pins -of_objects $cell -filter "direction == input"]
    set outputs [get_pins -of_objects $cell -filter "direction == output"]
    if {[llength $inputs] != 1 || [llength $outputs] != 1} {
      continue
    }
    set names {}
    foreach reader [leaf_loads [get_nets -of_objects $outputs]] {
      lappend names [get_property $reader lib_pin_name]
    }
    foreach name $async_pin_names {
      if {$name in $names} {
        lappend drivers $outputs
        break
      }
    }
    lappend drivers {*}[reset_tree_drivers $outputs $async_pin_names]
  }
  return [lsort -unique $drivers]
}

# A synchronizer's output falls only through its clear pin, never at a clock
# edge, because its data input is 1 or an earlier stage that the same clear
# empties. Paths launched at its clock on which the reset net falls are false.
set reset_trees [open $report_dir/6_reset_trees.txt w]
foreach cell [get_cells -quiet u_*reset_sync*] {
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    set drivers [reset_tree_drivers $pin $async_pin_names]
    if {[llength $drivers] > 0} {
      set_false_path -from $cell -fall_through $drivers
      puts $reset_trees "[get_full_name $cell] [llength $drivers]"
    }
  }
}
close $reset_trees

# worst paths per corner
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    report_checks -path_delay $delay -corner $corner -group_path_count 10 -endpoint_path_count 1 \
      -format json > $report_dir/6_paths_${corner}_${check}.json
  }
}

# core reset assertion, from the request register through the synchronizer's clear arc
set reset_request [get_cells -quiet core_reset_request_n_q*]
set reset_sync_outputs [get_pins -quiet -of_objects [get_cells -quiet u_core_reset_sync*] -filter "direction == output"]
if {[llength $reset_request] == 0 || [llength $reset_sync_outputs] == 0} {
  error "no core reset request register or synchronizer in the layout"
}
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    report_checks -path_delay $delay -corner $corner -from $reset_request -through $reset_sync_outputs \
      -group_path_count 10 -endpoint_path_count 1 -format json > $report_dir/6_reset_assertion_${corner}_${check}.json
    report_checks -path_delay $delay -corner $corner -from $reset_request -through $reset_sync_outputs \
      -fields {fanout cap slew} -digits 1 > $report_dir/6_reset_assertion_${corner}_${check}.txt
  }
}

# signal nets with two or more pins and no wire
set block [ord::get_db_block]
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}

# cells and area, with fill, decap and tap cells apart
set physical_patterns {FILLER* DECAP* TAPCELL*}
set logic_count 0
set logic_area 0.0
set macro_count 0
set macro_area 0.0
set physical_count 0
set clock_gates 0
set units [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $units / $units}]
  set physical 0
  foreach pattern $physical_patterns {
    if {[string match $pattern $name]} {
      set physical 1
    }
  }
  if {$physical} {
    incr physical_count
  } elseif {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr logic_count
    set logic_area [expr {$logic_area + $area}]
    if {[string match ICG* $name]} {
      incr clock_gates
    }
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $units / $units}]

set summary [open $report_dir/6_summary.txt w]
puts $summary "nets_routed $routed"
puts $summary "nets_unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $summary "unrouted $name"
}
puts $summary "cells $logic_count"
puts $summary "cell_area [format %.1f $logic_area]"
puts $summary "macros $macro_count"
puts $summary "macro_area [format %.1f $macro_area]"
puts $summary "physical_cells $physical_count"
puts $summary "clock_gates $clock_gates"
puts $summary "core_area [format %.1f $core_area]"
puts $summary "utilization [format %.4f [expr {($logic_area + $macro_area) / $core_area}]]"
close $summary
