# CROSSING CHECK
# Every path between two clocks must end in a max delay of the SDC. A
# register or macro pin of one clock that a register of another clock reaches
# is a crossing endpoint. It counts as unconstrained when no path to it from
# that clock is timed, or when the path is timed against the clock edges.
# Asynchronous clear pins are left out while recovery checks are off. With
# them on, the clear pins of the reset synchronizers are left out, because
# the SDC cuts them, and every other clear pin reached from another clock is
# listed.
set fy_crossing_limit 1000000

# Same pattern as the reset synchronizer exception of constraint.sdc. The SDC
# that the flow writes out after synthesis keeps the cut pins but not the
# procedure.
proc fy_is_reset_sync_flop {cell_name} {
  return [regexp {(^|[./])[^./]*sync[./](chain_q|chain_d|out_q|rst_no)(\\?\[[0-9]+\\?\])?(\$.*)?$} \
    $cell_name]
}

# FANOUT
# Every pin that get_fanout -flat reaches from the given pins, as a dict keyed
# by pin. get_fanout walks the cone of each start pin on its own, which does
# not finish on a variant top, so the cone is walked here one pin level at a
# time from the whole front, and every pin is expanded once. get_fanout stops
# at endpoints by itself, so the front needs no filtering.
proc fy_fanout_pins {pins} {
  set reached [dict create]
  foreach pin $pins {
    dict set reached $pin 1
  }
  set front $pins
  while {[llength $front] > 0} {
    set next {}
    foreach pin [get_fanout -from $front -pin_levels 1 -flat] {
      if {![dict exists $reached $pin]} {
        dict set reached $pin 1
        lappend next $pin
      }
    }
    set front $next
  }
  return $reached
}

proc fy_crossings {corner} {
  global fy_crossing_limit sta_recovery_removal_checks_enabled
  set checked 0
  set worst ""
  set unconstrained {}
  set clear_crossings {}
  set sync_clears 0

  # CAPTURE PINS
  set capture_pins [dict create]
  set clear_names [dict create]
  foreach clock [all_clocks] {
    set data_pins [all_registers -clock $clock -data_pins]
    set cut_pins [dict create]
    foreach pin [all_registers -clock $clock -async_pins] {
      set name [get_full_name $pin]
      if {!$sta_recovery_removal_checks_enabled} {
        dict set cut_pins $name 1
      } elseif {[fy_is_reset_sync_flop [get_full_name [get_cells -of_objects $pin]]]} {
        dict set cut_pins $name 1
        incr sync_clears
      } else {
        dict set clear_names $name 1
      }
    }
    set names [dict create]
    foreach pin $data_pins {
      set name [get_full_name $pin]
      if {[dict exists $cut_pins $name]} {
        continue
      }
      dict set names $pin $name
    }
    dict set capture_pins [get_name $clock] $names
  }

  foreach launch [all_clocks] {
    set launch_name [get_name $launch]
    set reached [fy_fanout_pins [all_registers -clock $launch -output_pins]]

    foreach capture [all_clocks] {
      set capture_name [get_name $capture]
      if {$capture_name eq $launch_name} {
        continue
      }

      # TIMED PATHS
      set path_ends [find_timing_paths -path_delay max -corner $corner -from $launch \
        -to $capture -group_path_count $fy_crossing_limit -endpoint_path_count 1]
      if {[llength $path_ends] >= $fy_crossing_limit} {
        error "more than $fy_crossing_limit crossing endpoints from $launch_name to $capture_name"
      }
      set timed [dict create]
      foreach path_end $path_ends {
        set pin [get_full_name [$path_end pin]]
        dict set timed $pin 1
        if {[dict exists $clear_names $pin]} {
          lappend clear_crossings "$launch_name to $capture_name at $pin"
        }
        if {![$path_end is_path_delay]} {
          lappend unconstrained "$launch_name to $capture_name at $pin, timed against the clock edges"
          continue
        }
        incr checked
        set slack [$path_end slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }

      # UNTIMED ENDPOINTS
      set untimed {}
      dict for {pin name} [dict get $capture_pins $capture_name] {
        if {[dict exists $reached $pin] && ![dict exists $timed $name]} {
          lappend untimed $name
        }
      }
      foreach name [lsort $untimed] {
        lappend unconstrained "$launch_name to $capture_name at $name, not timed"
      }

      report_checks -path_delay max -corner $corner -from $launch -to $capture \
        -group_path_count 1 -digits 1
    }
  }

  foreach line [lrange $unconstrained 0 19] {
    puts "unconstrained crossing: $line"
  }
  foreach line [lrange [lsort -unique $clear_crossings] 0 19] {
    puts "crossing into a clear pin: $line"
  }
  if {$worst ne ""} {
    set worst [sta::format_time $worst 1]
  } else {
    set worst none
  }
  return [dict create checked $checked unconstrained [llength $unconstrained] worst $worst \
    clear_crossings [llength [lsort -unique $clear_crossings]] sync_clears $sync_clears]
}
