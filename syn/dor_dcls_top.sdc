# Timing constraints of dor_dcls_top: one 64 MHz clock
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

# The asynchronous reset is synchronized inside the block, so only its release is timed,
# from the synchronizer onwards
set_input_delay -max $input_max -clock clk [get_ports rst_ni]
set_input_delay -min $input_min -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 $data_inputs
