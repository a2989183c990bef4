# core reset assertion, from the request register through the synchronizer's clear arc
set reset_request [get_cells -quiet u_core_reset_request*]
set register_outputs [lmap pin [all_registers -output_pins] {get_full_name $pin}]
set reset_sync_outputs {}
foreach pin [get_pins -quiet -of_objects [get_cells -quiet u_core_reset_sync*] -filter "direction == output"] {
  if {[get_full_name $pin] in $register_outputs} {
    lappend reset_sync_outputs $pin
  }
}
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

# core reset tree, levels of buffers and inverters from the synchronizer to each asynchronous pin
proc reset_tree_leaves {pin level async_pin_names} {
  set leaves {}
  foreach load [leaf_loads [get_nets -of_objects $pin]] {
    if {[get_property $load lib_pin_name] in $async_pin_names} {
      lappend leaves [get_full_name $load] $level
      continue
    }
    set cell [get_cells -of_objects $load]
    set inputs [get_pins -of_objects $cell -filter "direction == input"]
    set outputs [get_pins -of_objects $cell -filter "direction == output"]
    if {[llength $inputs] == 1 && [llength $outputs] == 1} {
      lappend leaves {*}[reset_tree_leaves $outputs [expr {$level + 1}] $async_pin_names]
    }
  }
  return $leaves
}
set leaves {}
foreach sync_output $reset_sync_outputs {
  lappend leaves {*}[reset_tree_leaves $sync_output 0 $async_pin_names]
}
if {[llength $leaves] == 0} {
  error "no asynchronous pin on the core reset tree"
}
array set leaf_level $leaves
set levels [lsort -integer [lmap {name level} $leaves {set level}]]
set depth [lindex $levels end]
set sync_names [lmap pin $reset_sync_outputs {get_full_name $pin}]
set core_tree [open $report_dir/6_core_reset_tree.txt w]
puts $core_tree "pins [array size leaf_level]"
puts $core_tree "depth [lindex $levels 0] $depth"

# The arrival of the asserting edge at each pin is read off the worst assertion
# path through it. A pin whose register reaches no timed endpoint has no such
# path and is counted apart.
proc tree_insertion {path sync_names leaf_array depth} {
  upvar $leaf_array leaf_level
  set start {}
  foreach point [lrange [get_property $path points] 0 [expr {$depth + 8}]] {
    set name [get_full_name [get_property $point pin]]
    if {$name in $sync_names} {
      set start [get_property $point arrival]
    } elseif {$start ne {} && [info exists leaf_level($name)]} {
      return [list $name [expr {[get_property $point arrival] - $start}]]
    }
  }
  return {}
}
foreach corner $::env(CORNERS) {
  array unset insertion
  foreach path [find_timing_paths -path_delay max -corner $corner -from $reset_request -through $reset_sync_outputs \
                  -group_path_count 1000000 -endpoint_path_count 1] {
    set found [tree_insertion $path $sync_names leaf_level $depth]
    if {[llength $found] == 2} {
      set insertion([lindex $found 0]) [lindex $found 1]
    }
  }
  foreach name [array names leaf_level] {
    if {[info exists insertion($name)]} {
      continue
    }
    foreach path [find_timing_paths -path_delay max -corner $corner -from $reset_request -through [get_pins $name] \
                    -group_path_count 1 -endpoint_path_count 1] {
      set found [tree_insertion $path $sync_names leaf_level $depth]
      if {[llength $found] == 2} {
        set insertion([lindex $found 0]) [lindex $found 1]
      }
    }
  }
  set delays [lsort -real [lmap name [array names insertion] {set insertion($name)}]]
  if {[llength $delays] == 0} {
    error "no assertion path through the core reset tree at $corner"
  }
  puts $core_tree "insertion $corner [llength $delays] [format %.1f [lindex $delays 0]] [format %.1f [lindex $delays end]]"
}
close $core_tree

# every failing assertion endpoint
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set failing [open $report_dir/6_reset_assertion_${corner}_${check}_failing.txt w]
    foreach path [find_timing_paths -path_delay $delay -corner $corner -from $reset_request \
                    -through $reset_sync_outputs -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if {$slack < 0} {
        puts $failing "[get_full_name [get_property $path endpoint]] [format %.1f $slack]"
      }
    }
    close $failing
  }
}
