# Winkler-PCU timing constraints

# Clock, 400 MHz, in picoseconds
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports i_clk]

# Jitter and margin. Jitter drops out of a hold check, which launches and
# captures on the same edge, and the skew of the built tree is timed exactly,
# so hold keeps a 20 ps margin only. At 50 ps every short path between two
# registers would be padded with delay cells.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets: the integrator's logic takes up to 30% of the period on each side
set in_max [expr {0.30 * $clk_period}]
set in_min 50
set out_max [expr {0.30 * $clk_period}]
set out_min 20

# Inputs
set clk_port [get_ports i_clk]
set data_inputs [all_inputs]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $clk_port]
set_input_delay -max $in_max -clock clk $data_inputs
set_input_delay -min $in_min -clock clk $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Outputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]
set_load 2.0 [all_outputs]

# The thermal trip pin is asynchronous and enters through a two-flop synchronizer,
# so no timing relation to the clock exists on it.
set_false_path -from [get_ports i_therm_trip]
