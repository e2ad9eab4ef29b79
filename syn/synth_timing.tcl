# Slow-corner timing of the synthesized netlist, run by the ORFS run target

set path_count 20
set report_file $::env(REPORTS_DIR)/synth_timing.txt
set paths_file $::env(REPORTS_DIR)/synth_paths.txt
set worst_file $::env(REPORTS_DIR)/synth_worst_path.txt

# Slow corner only
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(RESULTS_DIR)/1_synth.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
set_dont_use $::env(DONT_USE_CELLS)

# Units are the instances directly below the top. Once the hierarchical
# netlist is linked flat, a unit's name is the instance name up to its first
# divider. An escaped divider inside a name does not count, and escapes are
# dropped because the database and the timer escape brackets differently.
proc unit_of {instance_name} {
  if {![regexp {^((?:[^/\\]|\\.)*)/} $instance_name match unit]} {
    return "(top)"
  }
  return [string map {\\ ""} $unit]
}

# A pin's instance is its name without the last component, a port has none
proc unit_of_pin {pin_name} {
  if {![regexp {^(.*[^\\])/[^/]*$} $pin_name match instance_name]} {
    return "(top)"
  }
  return [unit_of $instance_name]
}

# Standard cells per unit, counted before buffering
set block [ord::get_db_block]
array set unit_cells {}
set macro_count 0
set instances_before [llength [$block getInsts]]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macro_count
    continue
  }
  set unit [unit_of [$inst getName]]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
  }
  incr unit_cells($unit)
}

# Buffer high-fanout nets and fix slew and capacitance. Without placement
# every pin sits at the origin, so only the gain-based pre-placement mode
# inserts buffers.
repair_design -pre_placement

# Worst slack and violations per unit, over every timed endpoint
array set unit_slack {}
array set unit_violations {}
foreach pin [sta::endpoints] {
  set slack [sta::endpoint_slack $pin core_clock max]
  if {$slack > 1e29} {
    continue
  }
  set unit [unit_of_pin [get_full_name $pin]]
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
  }
  if {![info exists unit_violations($unit)]} {
    set unit_violations($unit) 0
  }
  if {$slack < 0} {
    incr unit_violations($unit)
  }
}

# Summary and unit table
set out [open $report_file.tmp w]
puts $out "section summary"
puts $out "clock_period [get_property [get_clocks core_clock] period]"
puts $out "worst_slack [sta::time_sta_ui [sta::worst_slack_cmd max]]"
puts $out "tns [sta::time_sta_ui [sta::total_negative_slack_cmd max]]"
puts $out "violating_endpoints [sta::endpoint_violation_count max]"
puts $out "macros $macro_count"
puts $out "repair_buffers [expr {[llength [$block getInsts]] - $instances_before}]"
puts $out "slew_violations [sta::max_slew_violation_count]"
puts $out "capacitance_violations [sta::max_capacitance_violation_count]"
puts $out "section units"
foreach unit [lsort -unique [concat [array names unit_cells] [array names unit_slack]]] {
  set cells 0
  set slack "-"
  set violations 0
  if {[info exists unit_cells($unit)]} {
    set cells $unit_cells($unit)
  }
  if {[info exists unit_slack($unit)]} {
    set slack $unit_slack($unit)
    set violations $unit_violations($unit)
  }
  puts $out "$unit $cells $slack $violations"
}
puts $out "section end"
close $out

report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -format end > $paths_file
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} \
  -digits 1 > $worst_file

file rename -force $report_file.tmp $report_file
