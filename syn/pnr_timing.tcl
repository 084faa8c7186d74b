# Static timing of a routed netlist at one corner
# Environment: CORNER, LIBS, NETLIST, SPEF, SDC

# Read the corner's cells and macros
foreach lib $env(LIBS) {
  read_liberty $lib
}

# Read the routed netlist and its extracted wires
read_verilog $env(NETLIST)
link_design wk_pcu
read_spef $env(SPEF)
read_sdc $env(SDC)
set_propagated_clock [get_clocks clk]

# Give the port clocks the built tree's latency
source [file join [file dirname [info script]] port_clock.tcl]
align_port_clocks

# Summarize setup and hold
puts "summary: $env(CORNER) corner, propagated clock, extracted wires, slack in ps"
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_worst_slack -min -digits 1
report_tns -min -digits 1

# Show the port paths apart
report_clock_latency -digits 1
foreach {label delay side} {
  "setup from inputs" max from
  "setup to outputs" max to
  "hold from inputs" min from
  "hold to outputs" min to
} {
  set ports [expr {$side eq "from" ? [all_inputs] : [all_outputs]}]
  set path [lindex [find_timing_paths -path_delay $delay -$side $ports] 0]
  if {$path eq ""} {
    puts "ports: $label none"
  } else {
    puts [format "ports: %s %.1f" $label [expr {[$path slack] * 1e12}]]
  }
}

# Show the LDO paths: the held VID into the sequencers and the droop bypass
source [file join [file dirname [info script]] ldo_paths.tcl]
report_ldo_paths path:

# Show the worst paths each way
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay min -group_path_count 5 -format end
report_checks -path_delay max -fields {slew cap fanout} -digits 1
report_checks -path_delay min -fields {slew cap fanout} -digits 1
