# Routing and size check of a final layout
# Environment: LEFS, DEF

# Read the technology, the cells and the layout
foreach lef $env(LEFS) {
  read_lef $lef
}
read_def $env(DEF)
set block [ord::get_db_block]

# Count cells with signal pins apart from fill, taps and decaps, and the
# hold buffers among them, which timing repair names hold*
set cells 0
set hold_buffers 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set signal 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {SIGNAL CLOCK}} {
      set signal 1
      break
    }
  }
  if {!$signal} {
    continue
  }
  set area [expr {[$master getWidth] * [$master getHeight] / double([$block getDbUnitsPerMicron]) ** 2}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
    if {[string match hold* [$inst getName]]} {
      incr hold_buffers
    }
  }
}

# Compare with the core
set core [$block getCoreArea]
set units [$block getDbUnitsPerMicron]
set core_area [expr {[$core dx] * double([$core dy]) / $units / $units}]
set utilization [expr {100.0 * ($cell_area + $macro_area) / $core_area}]
puts [format "check: cells %d, macros %d" $cells $macros]
puts [format "check: hold buffers %d" $hold_buffers]
puts [format "check: area %.1f um2 in cells, %.1f um2 in macros" $cell_area $macro_area]
puts [format "check: core %.1f um2, utilization %.1f%%" $core_area $utilization]

# List every signal net that lacks a complete route
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "check: unrouted net [$net getName]"
    }
  }
}
puts "check: unrouted nets $unrouted"

# Ask the router's own connectivity check as well
puts "check: fully routed [design_is_routed -verbose]"
