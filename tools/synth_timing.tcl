set corner $::env(SYNTH_CORNER)
set top $::env(SYNTH_TOP)
set build_dir [file dirname $::env(SYNTH_NETLIST)]
set report_base $build_dir/timing_$corner

# cells before macros, so that commands stay in ps and fF
foreach library $::env(SYNTH_CELL_LIBS) {
  read_liberty $library
}
foreach library $::env(SYNTH_MACRO_LIBS) {
  read_liberty $library
}
read_verilog $::env(SYNTH_NETLIST)
link_design $top
read_sdc $::env(SYNTH_SDC)

# unclocked registers, ports without delays and unconstrained endpoints, one
# line each, so that the report fails on anything but the closing line
check_setup -verbose > $report_base.check_setup
set check_file [open $report_base.check_setup a]
puts $check_file "check_setup done"
close $check_file

# The reset trees are unbuffered before placement and each drives thousands of
# pins, so recovery and removal are left to the layout timing.
set sta_recovery_removal_checks_enabled 0

# worst slack on data pins alone, for comparison with the figures below
report_worst_slack -max -digits 1 > $report_base.worst_data_pins
report_worst_slack -min -digits 1 >> $report_base.worst_data_pins

# The preset and clear arcs, with their two false paths, are set by the script
# that the layout runs in its repairs and final report. Recovery and removal
# stay off until the unbuffered tree drivers below are made ideal.
source syn/pnr/reset_arcs.tcl
set sta_recovery_removal_checks_enabled 0

# The cell that drives a synchronized reset net gets no delay and no transition,
# as the ideal clock gets none, because the net is unbuffered before placement.
# The timer passes over set_ideal_network, so the delay and slew are assigned.
set ideal [open $report_base.ideal_resets w]
foreach cell [get_cells -quiet u_*reset_sync*] {
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    foreach driver [reset_tree_drivers $pin $async_pin_names] {
      set driver_cell [get_cells -of_objects $driver]
      set input [get_pins -of_objects $driver_cell -filter "direction == input"]
      set_assigned_delay -cell -from $input -to $driver 0
      set_assigned_transition 0 $driver
      puts $ideal "[get_full_name $driver] [get_property $driver_cell ref_name] [llength [leaf_loads [get_nets -of_objects $driver]]]"
    }
  }
}
close $ideal

# With the tree drivers ideal, release is timed from the synchronizer as a clock
# would be, so recovery and removal are checked from here on.
set sta_recovery_removal_checks_enabled 1

# whole design
report_worst_slack -max -digits 1 > $report_base.worst
report_worst_slack -min -digits 1 >> $report_base.worst
report_tns -max -digits 1 >> $report_base.worst
report_tns -min -digits 1 >> $report_base.worst
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format json > $report_base.setup.json
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 -format json > $report_base.hold.json
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 1 > $report_base.setup.txt

# core stall, worst path through the stall OR
set stall_pins {u_core/u_scalar/scalar_core_stall u_core/u_scalar/scalar_fetch_stall}
if {[info exists ::env(SYNTH_STALL_PINS)]} {
  set stall_pins $::env(SYNTH_STALL_PINS)
}
if {[llength $stall_pins] > 0} {
  report_checks -path_delay max -through [get_pins $stall_pins] -fields {fanout cap slew} -digits 1 \
    > $report_base.stall.txt
}

# core reset assertion, from the request register through the synchronizer's clear arc
set reset_request [get_cells -quiet u_core_reset_request*]
set reset_sync_outputs [get_pins -quiet -of_objects [get_cells -quiet u_core_reset_sync*] -filter "direction == output"]
if {[llength $reset_request] > 0 && [llength $reset_sync_outputs] > 0} {
  foreach {delay check} {max setup min hold} {
    report_checks -path_delay $delay -from $reset_request -through $reset_sync_outputs -group_path_count 10 \
      -endpoint_path_count 1 -format json > $report_base.reset.$check.json
  }
  report_checks -path_delay min_max -from $reset_request -through $reset_sync_outputs -fields {fanout cap slew} \
    -digits 1 > $report_base.reset.txt
} else {
  set missing [open $report_base.reset.txt w]
  puts $missing "no core reset request register or synchronizer"
  close $missing
}

# clock gates, and latches that a wrapper left in its simulation view would add
set gates [open $report_base.gates w]
puts $gates "period [get_property [get_clocks clk] period]"
foreach pattern {ICG* DHL* DLL*} {
  foreach cell [get_cells -hierarchical -filter "ref_name =~ $pattern" *] {
    puts $gates "cell [get_full_name $cell] [get_property $cell ref_name]"
  }
}
close $gates

# unit groups
set units {u_core/u_fetch u_core/u_scalar u_core/u_vector u_core/u_window u_core/u_pixel u_host u_stream_in u_stream_out u_dmem u_dma}
if {[info exists ::env(SYNTH_UNITS)]} {
  set units $::env(SYNTH_UNITS)
}
set leaf_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]

foreach unit $units {
  set unit_cells($unit) {}
}
foreach cell $leaf_cells {
  set path [split [get_full_name $cell] /]
  foreach depth {2 1} {
    set unit [join [lrange $path 0 [expr {$depth - 1}]] /]
    if {[llength $path] > $depth && [info exists unit_cells($unit)]} {
      lappend unit_cells($unit) $cell
      break
    }
  }
}

set counts [open $report_base.cells w]
puts $counts "total [llength $leaf_cells]"
foreach unit $units {
  puts $counts "$unit [llength $unit_cells($unit)]"
  if {[llength $unit_cells($unit)] > 0} {
    group_path -name $unit -to $unit_cells($unit)
  }
}
close $counts

report_checks -path_delay max -format slack_only > $report_base.groups
report_checks -path_delay min -format slack_only >> $report_base.groups
report_checks -path_delay max -group_path_count 1 -format json > $report_base.groups.setup.json
report_checks -path_delay min -group_path_count 1 -format json > $report_base.groups.hold.json
report_checks -path_delay max -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 \
  -format end > $report_base.failing
