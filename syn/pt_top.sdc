# =============================================================================
# pt_top.sdc : clock and port constraints, ASAP7 (times in ps)
# =============================================================================

set clock_period  1739
set input_max     [expr {0.20 * $clock_period}]
set input_min     20
set output_max    [expr {0.20 * $clock_period}]
set output_min    20

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
create_clock -name clk -period $clock_period [get_ports clk_i]

# The neighbours of the cluster sit on the same balanced tree as its
# registers, so the port budgets count from the clock at the registers.
# Synthesis takes them on a virtual clock of the same period, which it times
# from that edge. The layout gives them again against a register's clock pin
# (pnr_ports.sdc), so that each corner follows its own tree.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty -setup 50 [all_clocks]

# Hold compares launch and capture on the same edge, so cycle-to-cycle jitter
# does not apply to it, and from the clock tree on the skew is computed rather
# than estimated. Its uncertainty is the margin for on-chip variation, as no
# derate is set and the RAM macros have one Liberty file for both corners.
set_clock_uncertainty -hold  50 [all_clocks]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# A fifth of the period outside the block on each side
set data_inputs  [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs  [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set data_inputs  [lsearch -inline -all -not -exact $data_inputs [get_ports cold_rst_ni]]
set_input_delay  -max $input_max  -clock clk_ports $data_inputs
set_input_delay  -min $input_min  -clock clk_ports $data_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# Both resets are asynchronous and enter through the reset synchronizer, so no
# register samples the ports directly. The synchronizer's outputs are timed.
set_input_delay  -max $input_max  -clock clk_ports [get_ports {rst_ni cold_rst_ni}]
set_input_delay  -min $input_min  -clock clk_ports [get_ports {rst_ni cold_rst_ni}]
set_false_path -from [get_ports {rst_ni cold_rst_ni}]

# The cluster number is a strap that is static while the cluster runs
set_false_path -from [get_ports cluster_id_i*]
