# Per-corner slack and routing checks of a finished unit, run after the final report

set report_file $::env(REPORTS_DIR)/6_pnr_check.txt
set paths_file $::env(REPORTS_DIR)/6_pnr_paths.txt

# Slack of one corner in ps. A corner with no timed path reports none.
proc corner_slack {corner min_max} {
  set slack [sta::worst_slack -corner $corner -$min_max]
  if {$slack > 1e29} {
    return "none"
  }
  return [format %.2f $slack]
}

# Endpoints with negative slack in one corner, one path each
proc corner_violations {corner min_max} {
  set path_delay [expr {$min_max eq "max" ? "max" : "min"}]
  set count 0
  foreach path_end [find_timing_paths -corner $corner -path_delay $path_delay \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
    if {[$path_end slack] < 0} {
      incr count
    }
  }
  return $count
}

set block [ord::get_db_block]

# Standard cells without fillers, taps and other physical-only cells
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set out [open $report_file.tmp w]
puts $out "section design"
puts $out "clock_period [get_property [get_clocks core_clock] period]"
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "unrouted_nets $unrouted"
foreach corner {WC BC} {
  puts $out "section corner $corner"
  puts $out "setup_slack [corner_slack $corner max]"
  puts $out "setup_violations [corner_violations $corner max]"
  puts $out "hold_slack [corner_slack $corner min]"
  puts $out "hold_violations [corner_violations $corner min]"
}
puts $out "section end"
close $out

# Worst setup and hold path of each corner in full
set paths [open $paths_file w]
close $paths
foreach corner {WC BC} {
  foreach path_delay {max min} {
    report_checks -corner $corner -path_delay $path_delay -group_path_count 1 \
      -fields {fanout cap slew} -digits 1 >> $paths_file
  }
}

file rename -force $report_file.tmp $report_file
