# Timing constraints of dor_dcls_top and its units: one 64 MHz clock
set clock_period 15.625
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# Port budgets: external logic takes at most 40 % of the period on either side
set input_max  [expr {0.40 * $clock_period}]
set input_min  0.50
set output_max [expr {0.40 * $clock_period}]
set output_min 0.50

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_input_delay  -max $input_max  -clock clk [get_ports rst_ni]
set_input_delay  -min $input_min  -clock clk [get_ports rst_ni]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 $data_inputs

# Synthesis returns the design as an object, the router and STA by its name
set design [current_design]
if {![string match dor_* $design]} {
  set design [get_name $design]
}

# Reset release
# At the top rst_ni only feeds the reset synchronizers, so it is false there and the release is
# timed from the synchronizer registers. A unit's rst_ni comes from one of those registers or
# from the voted core-complex reset, which the ladder and the watchdog release while the clock
# runs, so it keeps its port budget and every recovery and removal check behind it is timed.
if {$design eq "dor_dcls_top"} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_driving_cell -lib_cell sg13g2_buf_4 [get_ports rst_ni]
}
