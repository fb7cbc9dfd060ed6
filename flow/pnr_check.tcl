# Sign-off check of a finished layout run: run by the flow's `run` target (RUN_SCRIPT), so the
# flow's variables name the results, the corners and their Liberty files. Prints each figure
# and exits non-zero on an unrouted net, a router DRC violation, negative setup or hold slack
# at any corner, or a result it cannot read.
source $::env(SCRIPTS_DIR)/load.tcl

set failures {}
proc fail {what} {
  global failures
  lappend failures $what
  puts "pnr-check: FAIL $what"
}

foreach needed {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists $::env(RESULTS_DIR)/$needed]} {
    puts "pnr-check: FAIL result $needed is missing"
    exit 1
  }
}
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Cells, area and utilization, from the database; fill, tap and other physical-only cells
# are counted apart.
set block [ord::get_db_block]
set logic_cells 0
set physical_cells 0
set cell_area 0.0
set dbu [expr {double([[ord::get_db_tech] getDbUnitsPerMicron])}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match "CORE_SPACER" $type] || [string match "CORE_WELLTAP" $type] ||
      [string match "ENDCAP*" $type] || [$master isFiller]} {
    incr physical_cells
    continue
  }
  incr logic_cells
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts [format "cells %d (and %d fill, tap and end cells)" $logic_cells $physical_cells]
puts [format "cell area %.1f um^2, core area %.1f um^2, utilization %.1f %%" $cell_area \
  $core_area [expr {100.0 * $cell_area / $core_area}]]

# Routing: every signal net with two or more connections has wires.
set unrouted 0
foreach net [$block getNets] {
  set sig [$net getSigType]
  if {$sig eq "POWER" || $sig eq "GROUND"} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "pnr-check: unrouted net [$net getName]"
    }
  }
}
puts "unrouted nets $unrouted"
if {$unrouted != 0} {
  fail "$unrouted unrouted nets"
}

# Router DRC: the last violation count the detailed router logged.
set route_log $::env(LOG_DIR)/5_2_route.log
set drc ""
if {[file exists $route_log]} {
  set handle [open $route_log r]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {Number of violations = ([0-9]+)} $line -> count]} {
      set drc $count
    }
  }
  close $handle
}
if {$drc eq ""} {
  fail "no violation count in $route_log"
} else {
  puts "router DRC violations $drc"
  if {$drc != 0} {
    fail "$drc router DRC violations"
  }
}

# Timing at every corner of the flow, setup and hold, on the extracted parasitics.
if {![info exists ::env(CORNERS)] || $::env(CORNERS) eq ""} {
  fail "the flow defines no CORNERS"
  set corners {}
} else {
  set corners $::env(CORNERS)
}
foreach corner $corners {
  foreach {check min_max} {setup -max hold -min} {
    if {[catch {
      set worst [worst_slack $min_max -corner $corner]
      set total [total_negative_slack $min_max -corner $corner]
    } message]} {
      fail "$corner $check slack not reported: $message"
      continue
    }
    if {![string is double -strict $worst] || ![string is double -strict $total]} {
      fail "$corner $check slack unreadable ($worst, $total)"
      continue
    }
    puts [format "%s %-5s worst slack %8.1f ps  total negative slack %10.1f ps" $corner \
      $check $worst $total]
    if {$worst < 0} {
      fail "$corner $check slack negative"
    }
  }
}

# The ports' own worst paths, read apart from the internal ones: an input may change at the
# clock edge (minimum delay 0), so hold at the inputs is the check that the ports' buffers meet.
foreach corner $corners {
  foreach {check min_max} {setup max hold min} {
    foreach {side ports} [list inputs [list -from [all_inputs -no_clocks]] \
        outputs [list -to [all_outputs]]] {
      set paths [find_timing_paths {*}$ports -path_delay $min_max -corner $corner \
        -group_path_count 1]
      if {[llength $paths] == 0} {
        fail "$corner $check: no timed path at the $side"
        continue
      }
      set worst [get_property [lindex $paths 0] slack]
      puts [format "%s %-5s %-7s worst slack %8.1f ps" $corner $check $side $worst]
      if {$worst < 0} {
        fail "$corner $check slack negative at the $side"
      }
    }
  }
}

# Delays on every port: a port without one would drop out of the slack figures above.
set port_errors [sta::check_timing_cmd 1 1 0 0 0 0 0]
foreach error $port_errors {
  fail "[lindex $error 0] [lrange $error 1 end]"
}
if {[llength $port_errors] == 0} {
  puts "port delays: every input and output has one"
}

if {[llength $failures] != 0} {
  puts "pnr-check: FAILED ([llength $failures] checks)"
  exit 1
}
puts "pnr-check: passed"
exit 0
