source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner WC
set summary_file $::env(FY_SUMMARY)

# DATA PINS ONLY
# Yosys leaves every reset net unbuffered, so a synchronizer output drives
# thousands of reset pins directly. Recovery and removal checks are switched
# off here and come back in layout once the resets are buffered. Every data
# pin, macro pin and output port is still timed.
set sta_recovery_removal_checks_enabled 0

# CELL COUNT AND AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cell_count
  if {[$master isBlock]} {
    incr macro_count
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# WORST PATH
set path_ends [find_timing_paths -path_delay max -corner $corner \
  -group_path_count 1 -sort_by_slack]
if {[llength $path_ends] == 0} {
  error "no constrained setup path in $::env(DESIGN_NAME)"
}
set worst [lindex $path_ends 0]

# A register or macro launch shows up as the clock port and then the clock
# pin, because clocks are ideal before placement.
set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}

proc fy_path_pins {path_end} {
  global clock_sources
  set pins [lreverse [[$path_end path] pins]]
  if {[lsearch -exact $clock_sources [get_full_name [lindex $pins 0]]] >= 0} {
    set pins [lrange $pins 1 end]
  }
  return $pins
}

# Logic levels are the cell outputs along a path, less the launching
# register or macro.
proc fy_logic_levels {pins} {
  set start_pin [lindex $pins 0]
  set start_inst ""
  if {![get_property $start_pin is_port]} {
    set start_inst [get_full_name [get_cells -of_objects $start_pin]]
  }
  set levels 0
  foreach pin $pins {
    if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    if {[get_full_name [get_cells -of_objects $pin]] ne $start_inst} {
      incr levels
    }
  }
  return $levels
}

set path_pins [fy_path_pins $worst]
set start_pin [lindex $path_pins 0]
set end_pin [lindex $path_pins end]
set levels [fy_logic_levels $path_pins]

set slack [sta::format_time [$worst slack] 1]

# PER CLOCK
# Each path is counted under its capture clock. A clock with no constrained
# path at all is reported as missing, which fails the summary check.
set clock_lines {}
foreach clock [lsort [lmap clock [all_clocks] {get_name $clock}]] {
  set clock_ends [find_timing_paths -path_delay max -corner $corner \
    -group_path_count 1 -sort_by_slack -to [get_clocks $clock]]
  if {[llength $clock_ends] == 0} {
    lappend clock_lines "worst setup slack (ps) $clock: none"
    continue
  }
  set clock_path [lindex $clock_ends 0]
  set clock_pins [fy_path_pins $clock_path]
  lappend clock_lines "worst setup slack (ps) $clock: [sta::format_time [$clock_path slack] 1]"
  lappend clock_lines "worst path $clock: [get_full_name [lindex $clock_pins 0]] to\
    [get_full_name [lindex $clock_pins end]], [fy_logic_levels $clock_pins] levels"
  report_checks -path_delay max -corner $corner -group_path_count 1 -digits 1 \
    -to [get_clocks $clock]
}

# CROSSINGS
source [file join [file dirname [info script]] crossings.tcl]
set crossings [fy_crossings $corner]

set failing 0
foreach path_end [find_timing_paths -path_delay max -corner $corner \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max -0.01] {
  incr failing
}

# REPORTS
report_checks -path_delay max -corner $corner -group_path_count 1 \
  -fields {fanout cap slew} -digits 1
report_tns -max -digits 1
report_clock_properties

# INTERNAL PATHS
# Port budgets of a single unit are estimates, so the worst path between
# registers and macros is reported as well. The ports are cut only here, after
# the figures above are taken.
set_false_path -from [all_inputs -no_clocks]
set_false_path -to [all_outputs]
set internal_ends [find_timing_paths -path_delay max -corner $corner \
  -group_path_count 1 -sort_by_slack]
set internal_slack none
set internal_start none
set internal_end none
set internal_levels none
if {[llength $internal_ends] > 0} {
  set internal_path [lindex $internal_ends 0]
  set internal_pins [fy_path_pins $internal_path]
  set internal_slack [sta::format_time [$internal_path slack] 1]
  set internal_start [get_full_name [lindex $internal_pins 0]]
  set internal_end [get_full_name [lindex $internal_pins end]]
  set internal_levels [fy_logic_levels $internal_pins]
  report_checks -path_delay max -corner $corner -group_path_count 1 -digits 1
}

# SUMMARY
set summary [open $summary_file w]
puts $summary "design: $::env(DESIGN_NAME)"
puts $summary "cells: $cell_count"
puts $summary "macros: $macro_count"
puts $summary "area (um2): [format %.1f $cell_area]"
puts $summary "corner: $corner"
puts $summary "worst setup slack (ps): $slack"
puts $summary "failing setup endpoints: $failing"
puts $summary "worst path start: [get_full_name $start_pin]"
puts $summary "worst path end: [get_full_name $end_pin]"
puts $summary "worst path logic levels: $levels"
foreach line $clock_lines {
  puts $summary $line
}
puts $summary "crossing paths checked: [dict get $crossings checked]"
puts $summary "unconstrained crossing paths: [dict get $crossings unconstrained]"
puts $summary "worst crossing setup slack (ps): [dict get $crossings worst]"
puts $summary "worst internal setup slack (ps): $internal_slack"
puts $summary "worst internal path: $internal_start to $internal_end"
puts $summary "worst internal path logic levels: $internal_levels"
close $summary
