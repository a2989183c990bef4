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
set reset_tree_counts {}
foreach cell [get_cells -quiet u_*reset_sync*] {
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    set drivers [reset_tree_drivers $pin $async_pin_names]
    if {[llength $drivers] > 0} {
      set_false_path -from $cell -fall_through $drivers
      lappend reset_tree_counts [get_full_name $cell] [llength $drivers]
    }
  }
}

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

# The core soft reset is asserted through clear arcs, which the timer follows
# only when told to.
set ::sta_recovery_removal_checks_enabled 1
set ::sta_preset_clear_arcs_enabled 1
