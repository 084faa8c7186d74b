# LDO paths

# Print the worst setup and hold slack of the held VID into the sequencers
# and into the droop bypass register, one line each. The flat netlist keeps
# the registers' names by unit, so the ends are found by name, and a group
# without cells or paths stops the run, because the names have then moved.
proc report_ldo_paths {prefix} {
  set held [get_cells -quiet {u_ldo.g_lane*nominal_r* u_ldo.g_lane*bypass_held_r*}]
  set regulate [get_cells -quiet u_droop.regulate_r*]
  set sequencers [get_cells -quiet u_dvfs.g_domain*]
  foreach {label ends} [list \
    "held VID into sequencers" [list -from $held -to $sequencers] \
    "regulate into sequencers" [list -from $regulate -to $sequencers] \
    "droop bypass register" [list -to $regulate]] {
    foreach {option cells} $ends {
      if {[llength $cells] == 0} {
        error "ldo paths: no cells for $label"
      }
    }
    foreach {delay check} {max setup min hold} {
      set path [lindex [find_timing_paths -path_delay $delay {*}$ends] 0]
      if {$path eq ""} {
        error "ldo paths: no $check path for $label"
      }
      puts [format "%s ldo %s %s %.1f ps, %s to %s" $prefix $label $check \
        [expr {[$path slack] * 1e12}] [get_full_name [[[$path path] start_path] pin]] \
        [get_full_name [$path pin]]]
    }
  }
}
