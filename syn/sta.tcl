# Static timing of the synthesized netlist
# Environment: NETLIST, SDC, LIB_DIR, CORNER (SS or FF)

# Read the slow or fast RVT libraries
set corner $env(CORNER)
foreach name {AO_RVT_@_nldm_211120.lib.gz INVBUF_RVT_@_nldm_220122.lib.gz OA_RVT_@_nldm_211120.lib.gz
              SEQ_RVT_@_nldm_220123.lib SIMPLE_RVT_@_nldm_211120.lib.gz} {
  read_liberty $env(LIB_DIR)/asap7sc7p5t_[string map [list @ $corner] $name]
}

# Read the RAM macros, which have one library for every corner, as in layout.
# Without them the macros are black boxes and their paths go untimed.
foreach name {fakeram7_128x64 fakeram7_256x32} {
  read_liberty $env(LIB_DIR)/$name.lib
}

# Time the netlist
read_verilog $env(NETLIST)
link_design wk_pcu
read_sdc $env(SDC)
puts "summary: $corner corner, ideal clock, no parasitics, slack in ps"
report_worst_slack -max
report_worst_slack -min
report_checks -path_delay max -format end -group_path_count 3

# List every endpoint that misses hold, with the start of its worst path
set misses [find_timing_paths -path_delay min -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]
puts "summary: $corner corner, [llength $misses] endpoints miss hold"
foreach path $misses {
  puts [format "hold miss %.1f ps, %s to %s" [expr {[$path slack] * 1e12}] \
    [get_full_name [[[$path path] start_path] pin]] [get_full_name [$path pin]]]
}

# Show the LDO paths: the held VID into the sequencers and the droop bypass
source [file join [file dirname [info script]] ldo_paths.tcl]
report_ldo_paths summary:
