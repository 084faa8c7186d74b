# Port clock latency

# Set the source latency of the port clocks from the clock arrival at the
# flip-flops, early and late. The RAM macros are left out because the tree
# clocks them some 200 ps ahead of the flip-flops, and an integrator's
# registers are balanced with the latter. Where both corners are loaded,
# the minimum arrivals are the fast corner's and the maximum the slow one's.
proc ::align_port_clocks {} {
  foreach analysis {min max} {
    set early($analysis) {}
    set late($analysis) {}
  }
  foreach pin [all_registers -clock_pins -clock clk] {
    if {[get_property [get_cells -of_objects $pin] is_memory]} {
      continue
    }
    foreach analysis {min max} {
      set arrival [get_property $pin arrival_${analysis}_rise]
      if {$early($analysis) eq {} || $arrival < $early($analysis)} {
        set early($analysis) $arrival
      }
      if {$late($analysis) eq {} || $arrival > $late($analysis)} {
        set late($analysis) $arrival
      }
    }
  }
  if {$early(min) eq {}} {
    error "no flip-flop clocked by clk"
  }

  # Setup takes the maximum arrivals, hold the minimum ones
  foreach {clock analysis} {clk_port_setup max clk_port_hold min} {
    set_clock_latency -source -early $early($analysis) [get_clocks $clock]
    set_clock_latency -source -late $late($analysis) [get_clocks $clock]
  }
  puts [format "port clock latency: setup early %.1f late %.1f, hold early %.1f late %.1f" \
    $early(max) $late(max) $early(min) $late(min)]
}

# Align the port clocks before each timing repair of a layout step. The
# flow calls the same procedure after the clock tree and after global
# routing, each time with the parasitics that the repair then uses.
# The flow's own procedure is checked for, so that a flow without it stops
# here instead of repairing against ideal port clocks.
if {[info exists ::env(SCRIPTS_DIR)] && [info procs ::repair_timing_helper] eq {}} {
  error "the flow has no repair_timing_helper to align the port clocks before"
}
if {[info procs ::repair_timing_helper] ne {} && [info procs ::repair_timing_unaligned] eq {}} {
  rename ::repair_timing_helper ::repair_timing_unaligned
  proc ::repair_timing_helper {args} {
    align_port_clocks
    repair_timing_unaligned {*}$args
  }
}
