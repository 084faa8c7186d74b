# Winkler-PCU timing constraints

# Clock, 400 MHz, in picoseconds
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports i_clk]

# Clocks of the integrator's registers at the ports. They have no pin, so
# the latency of the built tree reaches them only as a source latency, which
# the layout and its timing check set from the clock arrival at this block's
# flip-flops once the tree is built. Before the tree every clock is ideal.
# The maximum port delays take one clock and the minimum delays another,
# because one set of constraints times the slow and the fast corner at once
# in layout and the tree is much faster at the fast one: the first follows the
# maximum arrivals (slow corner), the second the minimum arrivals (fast corner).
create_clock -name clk_port_setup -period $clk_period
create_clock -name clk_port_hold -period $clk_period

# Jitter and margin. Jitter drops out of a hold check, which launches and
# captures on the same edge, and the skew of the built tree is timed exactly,
# so hold keeps a 20 ps margin only. At 50 ps every short path between two
# registers would be padded with delay cells.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Port budgets: the integrator's logic takes up to 30% of the period on each side
set in_max [expr {0.30 * $clk_period}]
set in_min 50
set out_max [expr {0.30 * $clk_period}]
set out_min 20

# Inputs
set clk_port [get_ports i_clk]
set data_inputs [all_inputs]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $clk_port]
set_input_delay -max $in_max -clock clk_port_setup $data_inputs
set_input_delay -min $in_min -clock clk_port_hold -add_delay $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Outputs
set_output_delay -max $out_max -clock clk_port_setup [all_outputs]
set_output_delay -min $out_min -clock clk_port_hold -add_delay [all_outputs]
set_load 2.0 [all_outputs]

# The thermal trip and LDO fault pins are asynchronous and each enters through a
# two-flop synchronizer, so no timing relation to the clock exists on them.
set_false_path -from [get_ports i_therm_trip]
set_false_path -from [get_ports {i_ldo_fault[*]}]

# Leave every path from the socket straps untimed. The specification has them
# stable from two cycles before the last reset edge until i_rst_n falls again,
# so the sharing registers that take reset values from them load settled values
# at the last reset edge, and the coordinator's socket range, which reads them
# directly on the running sum's path, sees them settled while it runs.
set_false_path -from [get_ports {i_socket_id[*] i_socket_count[*] i_share_strap}]
