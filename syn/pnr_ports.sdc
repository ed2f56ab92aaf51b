# =============================================================================
# pnr_ports.sdc : layout port delays against a register's clock
# =============================================================================

# The layout reads this file after pt_top.sdc. Each port delay is given again
# against the real clock as it reaches one register, so that once the tree is
# built every corner times its ports against its own insertion delay. While
# the clock is ideal that arrival is the edge itself, and the delays time as
# on the virtual clock. Synthesis reads a reference pin as the clock at its
# source port, which would move every budget by the depth of the tree, so
# synthesis keeps the virtual clock.

# The last stage of the cluster reset synchronizer is the reference, because it
# lies in pt_top's own logic outside the kept units, can be neither merged nor
# removed, and keeps its RTL name with an ending for the kind of register.
set port_reference [get_pins {u_reset_sync.sync_q[1]*/CLK}]
if {[llength $port_reference] != 1} {
  error "pnr_ports.sdc: no single register u_reset_sync.sync_q\[1\]"
}

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# The delays on the virtual clock go with it
delete_clock [get_clocks clk_ports]

set_input_delay  -max $input_max  -clock clk -reference_pin $port_reference $data_inputs
set_input_delay  -min $input_min  -clock clk -reference_pin $port_reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $port_reference [all_outputs]
set_input_delay  -max $input_max  -clock clk -reference_pin $port_reference [get_ports {rst_ni cold_rst_ni}]
set_input_delay  -min $input_min  -clock clk -reference_pin $port_reference [get_ports {rst_ni cold_rst_ni}]
