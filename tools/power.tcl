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

# every net of the netlist carries its own toggle count and high time from the netlist run
set start [clock seconds]
read_saif -scope $::env(POWER_SCOPE) $::env(POWER_SAIF)
report_activity_annotation > $base.annotation
report_power -digits 6 > $base.power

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
report_power -highest_power_instances 20 -digits 6 > $base.highest
puts "power reports took [expr {[clock seconds] - $start}] s"
