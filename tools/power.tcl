set top $::env(POWER_TOP)
set base $::env(POWER_REPORT)

foreach library $::env(POWER_CELL_LIBS) {
  read_liberty $library
}
foreach library $::env(POWER_MACRO_LIBS) {
  read_liberty $library
}
read_verilog $::env(POWER_NETLIST)
link_design $top
read_sdc $::env(POWER_SDC)

# stage times and propagation passes, which land in the power reports
sta::set_debug stats 1
sta::set_debug power_activity 1

read_saif -scope $top $::env(POWER_SAIF)
report_activity_annotation > $base.annotation
report_power -digits 6 > $base.power

# units
set units {}
foreach unit $::env(POWER_UNITS) {
  set cell [get_cells -quiet $unit]
  if {[llength $cell] == 0} {
    puts "no unit $unit"
    exit 1
  }
  lappend units $cell
}
report_power -instances $units -digits 6 > $base.units

# Origin of the activity at every pin that starts a propagation: register and macro outputs, clock-gate
# enables and input ports. A pin left at the default takes 10% of the clock rate.
set sources [open $base.sources w]
foreach {kind pattern filter} {
  register DFF* {direction == output}
  clock_gate ICG* {direction == input && lib_pin_name == ENA}
  macro fake* {direction == output}
} {
  foreach pin [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ $pattern" *] -filter $filter] {
    puts $sources "$kind [lindex [get_property $pin activity] 2]"
  }
}
foreach port [get_ports -filter "direction == input"] {
  puts $sources "input [lindex [get_property $port activity] 2]"
}
close $sources

# the same with every unannotated source at zero activity, which bounds their share
set_power_activity -input -density 0 -duty 0.5
report_power -digits 6 > $base.power_quiet
