# Synthesis of the default build at the ASAP7 slow corner
# Arguments: file list, constraints, output folder, threads
lassign $argv file_list sdc out threads

# Cell libraries, RVT slow corner; the macros come last
if {[info exists env(FLOW_HOME)]} { set flow $env(FLOW_HOME) } else { set flow /opt/orfs/flow }
set lib_dir $flow/platforms/asap7/lib/NLDM
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeram7_128x64.lib
  fakeram7_256x32.lib
} {
  read_liberty $lib_dir/$lib
}

# Read the design without the macro models
set files {}
set parameters {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {[regexp {^-G(\w+)=(.*)$} $line -> name value]} {
    lappend parameters -parameter $name=$value
  } elseif {$line ne "" && ![string match "-*" $line] && ![string match "//*" $line]} {
    lappend files $line
  }
}
close $handle
set_reset_inputs i_rst_n
set_design_rules -same_polarity
set_thread_count $threads
read_rtl -top wk_pcu {*}$parameters {*}$files
read_sdc $sdc

# Build for 1,950 ps and time against the constraints' 2,500 ps. Built at the
# constraint itself, the tool spends all spare time on area down to its own
# layout estimate, which on the whole design reads up to 360 ps more hopeful
# than its timer (2,150 ps still left 157 ps to find).
synthesize -period 1950
write_netlist $out/wk_pcu.v

# Reports
report_cell_usage
report_design_area
puts "summary: worst setup slack [format %.1f [worst_slack -max]] ps"
report_checks -path_count 3

# One line per timed endpoint, for the worst slack of each unit
puts "endpoints:"
report_checks -path_count 1000000 -format end
