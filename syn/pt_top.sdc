# =============================================================================
# pt_top.sdc : clock and port constraints, ASAP7 (times in ps)
# =============================================================================

set clock_period  1739
set input_max     [expr {0.20 * $clock_period}]
set input_min     20
set output_max    [expr {0.20 * $clock_period}]
set output_min    20

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: a fifth of the period outside the block on each side
set data_inputs  [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs  [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set data_inputs  [lsearch -inline -all -not -exact $data_inputs [get_ports cold_rst_ni]]
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Both resets are asynchronous and released through the synchronizer
set_input_delay  -max $input_max  -clock clk [get_ports {rst_ni cold_rst_ni}]
set_input_delay  -min $input_min  -clock clk [get_ports {rst_ni cold_rst_ni}]
set_false_path -from [get_ports {rst_ni cold_rst_ni}]

# The cluster number is a static strap
set_false_path -from [get_ports cluster_id_i*]
