# times in ps and loads in fF, the units of the asap7 cell libraries

set clock_period 2778

create_clock -name clk -period $clock_period [get_ports clk]

# port budgets
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# port electrical
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# rst_n is asserted at any time and released through the two-flop reset
# synchronizer, so no path from the port is timed. The synchronized reset stays timed.
set_false_path -from [get_ports rst_n]
