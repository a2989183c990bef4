set report_dir $::env(REPORTS_DIR)

# worst paths per corner without the preset and clear arcs, for comparison
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -endpoint_path_count 1 \
      -format json > $report_dir/6_paths_${corner}_${check}_no_clear_arcs.json
  }
}

# preset and clear arcs, with the false paths that come with them
source [file join [file dirname [info script]] reset_arcs.tcl]

set reset_trees [open $report_dir/6_reset_trees.txt w]
foreach {cell count} $reset_tree_counts {
  puts $reset_trees "$cell $count"
}
close $reset_trees

# worst paths per corner
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    report_checks -path_delay $delay -corner $corner -group_path_count 10 -endpoint_path_count 1 \
      -format json > $report_dir/6_paths_${corner}_${check}.json
  }
}

# slew, load and fanout limits, every violator per corner
foreach corner $::env(CORNERS) {
  report_check_types -max_slew -max_capacitance -max_fanout -violators -corner $corner \
    > $report_dir/6_limits_${corner}.txt
  set limits [open $report_dir/6_limits_${corner}.txt a]
  puts $limits "limits done"
  close $limits
}

# unclocked registers, ports without delays and unconstrained endpoints
check_setup -verbose > $report_dir/6_check_setup.txt
set setup_checks [open $report_dir/6_check_setup.txt a]
puts $setup_checks "check_setup done"
close $setup_checks

# core soft reset, for a block that asserts it through clear pins
if {$::env(CORE_RESET_REPORT)} {
  source [file join [file dirname [info script]] core_reset_report.tcl]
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
