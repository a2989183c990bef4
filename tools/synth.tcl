lassign $argv build_dir threads effort

set top $::env(SYNTH_TOP)
set design_list $::env(SYNTH_DESIGN_LIST)
set sdc_file $::env(SYNTH_SDC)

# The cell libraries go first because the first file sets the time unit (ps)
# and the macro libraries are in ns.
foreach library $::env(SYNTH_CELL_LIBS) {
  read_liberty $library
}
foreach library $::env(SYNTH_MACRO_LIBS) {
  read_liberty $library
}
set_dont_use $::env(SYNTH_DONT_USE)

# sources
set sources {}
set list_file [open $design_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

set rtl_options [list -top $top]
foreach parameter $::env(SYNTH_PARAMETERS) {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources

# settings
# the core and its units stay apart so that cells and endpoints count per unit
set_keep_hierarchy {*}$::env(SYNTH_KEEP_MODULES)
set_reset_inputs rst_n
set_design_rules -same_polarity
set_thread_count $threads

read_sdc $sdc_file

# inner stages guide the equivalence checker and leave the netlist unchanged
set synthesis_options [list -effort $effort]
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend synthesis_options -stages $::env(SYNTH_STAGES)
}
synthesize {*}$synthesis_options

# reports
report_results > $build_dir/gatesyn_results.txt
report_estimate -path_count 10 > $build_dir/gatesyn_estimate.txt
report_cell_usage > $build_dir/gatesyn_cells.txt
report_memories > $build_dir/gatesyn_memories.txt
report_checks -path_count 10 -format end > $build_dir/gatesyn_checks.txt
report_checks -path_count 1000000 -slack_max 0 -format end > $build_dir/gatesyn_failing.txt
report_checks -path_count 5 -format full > $build_dir/gatesyn_paths.txt
# the fate of every register bit, for the bits that FLOW-050 counts as constant
write_register_record $build_dir/gatesyn_registers.txt

write_netlist $build_dir/$top.v
