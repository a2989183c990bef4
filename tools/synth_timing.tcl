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

# The reset trees are unbuffered before placement and each drives thousands of
# pins, so recovery and removal are left to the layout timing.
set sta_recovery_removal_checks_enabled 0

# worst slack on data pins alone, for comparison with the figures below
report_worst_slack -max -digits 1 > $report_base.worst_data_pins
report_worst_slack -min -digits 1 >> $report_base.worst_data_pins

# synchronized reset trees, from each synchronizer output to the asynchronous pins
set async_pin_names {RESETN SETN}
if {[info exists ::env(SYNTH_ASYNC_PINS)]} {
  set async_pin_names $::env(SYNTH_ASYNC_PINS)
}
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

# The cell that drives a synchronized reset net gets no delay and no transition,
# as the ideal clock gets none, because the net is unbuffered before placement.
# The timer passes over set_ideal_network, so the delay and slew are assigned.
# A synchronizer's output falls only through its clear pin, never at a clock
# edge, because its data input is 1 or an earlier stage that the same clear
# empties. Paths launched at its clock on which the reset net falls are false.
set ideal [open $report_base.ideal_resets w]
foreach cell [get_cells -quiet u_*reset_sync*] {
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    set drivers [reset_tree_drivers $pin $async_pin_names]
    if {[llength $drivers] == 0} {
      continue
    }
    set_false_path -from $cell -fall_through $drivers
    foreach driver $drivers {
      set driver_cell [get_cells -of_objects $driver]
      set input [get_pins -of_objects $driver_cell -filter "direction == input"]
      set_assigned_delay -cell -from $input -to $driver 0
      set_assigned_transition 0 $driver
      puts $ideal "[get_full_name $driver] [get_property $driver_cell ref_name] [llength [leaf_loads [get_nets -of_objects $driver]]]"
    }
  }
}
close $ideal

# The release of a preset or clear leaves the register output unchanged, yet the
# library gives that arc under a condition on the other asynchronous pin, which
# the timer does not prune. Paths that pass an asynchronous pin rising and go on
# through its register are therefore false. Recovery and removal checks end at
# the pin, so this exception leaves them as they are.
set async_pins [all_registers -async_pins]
foreach pin $async_pins {
  if {[get_property $pin lib_pin_name] ni $async_pin_names} {
    error "asynchronous pin [get_full_name $pin] is not active low"
  }
}
if {[llength $async_pins] > 0} {
  set async_outputs [get_pins -of_objects [get_cells -of_objects $async_pins] -filter "direction == output"]
  set_false_path -rise_through $async_pins -through $async_outputs
}

# The core soft reset is asserted through the clear pins of its synchronizer and
# of the core registers, and the cleared outputs are sampled at the next edge.
# The timer follows no path through a preset or clear arc unless told to.
set sta_preset_clear_arcs_enabled 1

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
set reset_request [get_cells -quiet core_reset_request_n_q*]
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
