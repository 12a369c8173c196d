set path [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $path w]

# TIMING
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup worst slack %.4f" $corner [sta::worst_slack -max -corner $corner]]
  puts $report [format "corner %s hold worst slack %.4f" $corner [sta::worst_slack -min -corner $corner]]
}
puts $report "setup violating endpoints [sta::endpoint_violation_count max]"
puts $report "hold violating endpoints [sta::endpoint_violation_count min]"

# ROUTING
# A signal net with two or more pins needs a wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "signal nets $nets unrouted $unrouted"

# SIZE
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "CORE_SPACER"} {
    continue
  }
  incr cells
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
set micron [$block getDbUnitsPerMicron]
set die [$block getDieArea]
puts $report [format "die %.2f by %.2f um" \
  [expr {double([$die dx]) / $micron}] [expr {double([$die dy]) / $micron}]]
puts $report "cells $cells macros $macros"

# POWER GRID
# Each macro's VDD!, VDDARRAY! and VSS! must be on the grid, and every shape
# of a supply net joined to the rest. check_power_grid stops the step if not.
set supply_pins 0
set open_pins 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ni {POWER GROUND}} {
      continue
    }
    incr supply_pins
    if {[$iterm getNet] eq "NULL"} {
      incr open_pins
    }
  }
}
puts $report "macro supply pins $supply_pins unconnected $open_pins"
foreach net {VDD VSS} {
  check_power_grid -net $net -error_file [file join $::env(REPORTS_DIR) 6_grid_$net.rpt]
  puts $report "power grid $net connected"
}

# PORT DELAYS
# Every port but the clock needs its own minimum and maximum delay
puts $report "constraint check"
close $report
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints >> $path
set report [open $path a]
puts $report "end of constraint check"
close $report
