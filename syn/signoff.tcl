source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set summary_file $::env(FY_SUMMARY)
set spef_file $::env(RESULTS_DIR)/6_final.spef
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt

# PARASITICS
if {![file exists $spef_file]} {
  error "no extracted parasitics in $spef_file"
}
read_spef $spef_file
set_propagated_clock [all_clocks]

# SLACK PER CORNER
# Recovery and removal checks are on here, because the reset nets are
# buffered by now.
proc fy_worst_slack {corner delay} {
  set path_ends [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count 1 -sort_by_slack]
  if {[llength $path_ends] == 0} {
    error "no constrained $delay path at corner $corner"
  }
  return [sta::format_time [[lindex $path_ends 0] slack] 1]
}

set results {}
set failed 0
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set slack [fy_worst_slack $corner $delay]
    lappend results "worst $check slack $corner (ps): $slack"
    if {$slack < 0} {
      set failed 1
    }
  }
  report_checks -path_delay min_max -corner $corner -group_path_count 1 -digits 1
}

# CROSSINGS
source [file join [file dirname [info script]] crossings.tcl]
foreach corner {WC BC} {
  set crossings [fy_crossings $corner]
  set crossing_slack [dict get $crossings worst]
  lappend results "crossing paths checked $corner: [dict get $crossings checked]"
  lappend results "unconstrained crossing paths $corner: [dict get $crossings unconstrained]"
  lappend results "worst crossing setup slack $corner (ps): $crossing_slack"
  lappend results "reset synchronizer clear pins cut $corner: [dict get $crossings sync_clears]"
  lappend results "clear pins reached across clocks $corner: [dict get $crossings clear_crossings]"
  if {[dict get $crossings unconstrained] > 0} {
    set failed 1
  }
  # A flop cleared from another clock's reset, other than a reset
  # synchronizer, releases out of step with its own clock.
  if {[dict get $crossings clear_crossings] > 0} {
    set failed 1
  }
  if {$crossing_slack ne "none" && $crossing_slack < 0} {
    set failed 1
  }
}

# CLOCK INSERTION DELAY
# The smallest and largest latency to a register of each clock.
foreach clock [all_clocks] {
  foreach corner {WC BC} {
    sta::redirect_string_begin
    report_clock_latency -clock $clock -scene $corner -digits 1
    set text [sta::redirect_string_end]
    set latencies [regexp -all -inline -line {^\s*([0-9.]+)\s+([0-9.]+) latency$} $text]
    if {[llength $latencies] == 0} {
      error "no clock latency for [get_name $clock] at corner $corner"
    }
    set earliest {}
    set latest {}
    foreach {line early late} $latencies {
      lappend earliest $early
      lappend latest $late
    }
    lappend results [format "clock insertion delay %s %s (ps): %.1f to %.1f" $corner \
      [get_name $clock] [tcl::mathfunc::min {*}$earliest] [tcl::mathfunc::max {*}$latest]]
  }
}

# ROUTING
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
lappend results "unrouted nets: $unrouted"
if {$unrouted > 0} {
  set failed 1
}

if {![file exists $drc_file]} {
  error "no router DRC report in $drc_file"
}
set drc_count 0
set drc [open $drc_file r]
while {[gets $drc line] >= 0} {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc_count
  }
}
close $drc
lappend results "router DRC violations: $drc_count"
if {$drc_count > 0} {
  set failed 1
}

# CELL COUNT AND AREA
# Filler and tap cells are left out, so the figures compare with synthesis.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]

# SUMMARY
set summary [open $summary_file w]
puts $summary "design: $::env(DESIGN_NAME)"
puts $summary "cells: $cell_count"
puts $summary "area (um2): [format %.1f $cell_area]"
puts $summary "die area (um2): [format %.1f $die_area]"
foreach line $results {
  puts $summary $line
}
puts $summary "result: [expr {$failed ? {FAIL} : {PASS}}]"
close $summary
