# CLOCK PERIODS
# The flow hands the first period in this file to abc, so cclk comes first.
set clk_period 3125
set aclk_period 3125
set pclk_period 10000

# PORT BUDGETS
# Logic outside the block takes this share of the cycle on every input and
# output. The minimum input delay is a fast external clock-to-output time and
# the minimum output delay is the negative of an external hold time.
set io_share 0.3
set input_delay_min 50
set output_hold 20
set port_driver BUFx2_ASAP7_75t_R
set port_load 4

# CLOCKS
# Units run on the controller clock whether their port is cclk_i or clk_i.
set clock_periods [dict create]

# A subscript pattern on a missing bus stops OpenSTA, so bus bits are found
# by name instead.
proc fy_bus_bits {base_name} {
  set bits {}
  foreach port [get_ports -quiet "$base_name*"] {
    if {[regexp {^(.*)\[[0-9]+\]$} [get_full_name $port] match name] && $name eq $base_name} {
      lappend bits $port
    }
  }
  return $bits
}

proc fy_clock {name period pattern} {
  global clock_periods
  set clock_ports [get_ports -quiet $pattern]
  if {[llength $clock_ports] == 1} {
    create_clock -name $name -period $period $clock_ports
    dict set clock_periods $name $period
  }
}

fy_clock cclk $clk_period cclk_i
fy_clock cclk $clk_period clk_i
fy_clock pclk $pclk_period pclk_i
fy_clock rt_aclk $aclk_period rt_aclk_i

# A variant top has a bus of port clocks and fy_port has a single one.
set aclk_count [llength [fy_bus_bits aclk_i]]
if {$aclk_count == 0} {
  fy_clock aclk0 $aclk_period aclk_i
}
for {set index 0} {$index < $aclk_count} {incr index} {
  fy_clock aclk$index $aclk_period "aclk_i\[$index\]"
}

if {![dict exists $clock_periods cclk] && ![dict exists $clock_periods aclk0]} {
  error "no controller or port clock found on [current_design]"
}

# PORT DOMAINS
# APB ports belong to pclk and rt_ ports to rt_aclk. The AXI buses of a
# variant top, and the port-clock buses of fy_regs, are split among the port
# clocks by index. The AXI side of fy_port, with its counters, port-clock
# configuration and reset wake flag, belongs to aclk0. Every other port, and
# every port whose clock the design lacks, belongs to cclk. wake_o is an OR
# of flags from every domain and the clock generator synchronizes it, so it
# is kept with pclk and only its pclk part is timed.
set apb_ports {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
  prdata_o pready_o pslverr_o irq_o wake_o presetn_i prst_ni}
set port_bus_ports {s_* aresetn_i arst_ni port_stats_i stats_clear_o port_acfg_o}
set unit_axi_ports {aw_* w_* b_* ar_* r_* active_o arst_ni acfg_i stats_clear_i stats_o
  reset_wake_o}

proc fy_port_clock {port_name} {
  global apb_ports port_bus_ports unit_axi_ports clock_periods aclk_count
  regexp {^([^\[]+)(\[([0-9]+)\])?$} $port_name match base_name subscript bit
  set clock cclk

  foreach pattern $apb_ports {
    if {[string match $pattern $base_name]} {
      set clock pclk
    }
  }
  if {[string match rt_* $base_name]} {
    set clock rt_aclk
  }
  if {$clock eq "cclk" && $aclk_count > 0 && $bit ne ""} {
    foreach pattern $port_bus_ports {
      if {[string match $pattern $base_name]} {
        set bus_width [llength [fy_bus_bits $base_name]]
        set clock aclk[expr {$bit / ($bus_width / $aclk_count)}]
      }
    }
  }
  if {$clock eq "cclk" && $aclk_count == 0} {
    foreach pattern $unit_axi_ports {
      if {[string match $pattern $base_name]} {
        set clock aclk0
      }
    }
  }

  if {[dict exists $clock_periods $clock]} {
    return $clock
  }
  return cclk
}

set clock_ports [concat [get_ports -quiet {cclk_i clk_i pclk_i rt_aclk_i aclk_i}] [fy_bus_bits aclk_i]]
set domain_inputs [dict create]
set domain_outputs [dict create]

foreach port [get_ports *] {
  if {[lsearch -exact $clock_ports $port] >= 0} {
    continue
  }
  set clock [fy_port_clock [get_full_name $port]]
  if {[get_property $port direction] eq "input"} {
    dict lappend domain_inputs $clock $port
  } else {
    dict lappend domain_outputs $clock $port
  }
}

# PORT CLOCKS
# The blocks around a unit launch and capture on the same clock tree as the
# unit, so a unit's port delays are given against the clock pin of one of its
# own registers, and each corner then follows its own insertion delay. The
# first rising-edge register clock pin by name is taken, so that every stage
# picks the same one. No ideal latency is set before clock tree synthesis,
# because it would move the reference pin and the registers alike. A variant
# top keeps its ports on the real clocks with no latency, because the system
# around it has a tree of its own. A clock with no register of its own has
# its ports timed against the clock edge.
set is_unit [expr {![string match fy_lpddrc_* [current_design]]}]
set reference_pins [dict create]
dict for {clock period} $clock_periods {
  if {!$is_unit} {
    continue
  }
  set clock_pins [lsort [lmap pin [all_registers -rise_clock [get_clocks $clock] \
    -edge_triggered -clock_pins] {get_full_name $pin}]]
  if {[llength $clock_pins] > 0} {
    dict set reference_pins $clock [get_pins [lindex $clock_pins 0]]
    puts "port delays of $clock against [lindex $clock_pins 0]"
  } else {
    puts "no register on $clock, so its port delays are against the clock edge"
  }
}

proc fy_delay_clock {clock} {
  global reference_pins
  if {[dict exists $reference_pins $clock]} {
    return [list -clock $clock -reference_pin [dict get $reference_pins $clock]]
  }
  return [list -clock $clock]
}

# INPUT AND OUTPUT DELAYS
dict for {clock ports} $domain_inputs {
  set period [dict get $clock_periods $clock]
  set delay_clock [fy_delay_clock $clock]
  set_input_delay {*}$delay_clock -max [expr {$period * $io_share}] $ports
  set_input_delay {*}$delay_clock -min $input_delay_min $ports
  set_driving_cell -lib_cell $port_driver -pin Y $ports
}

dict for {clock ports} $domain_outputs {
  set period [dict get $clock_periods $clock]
  set delay_clock [fy_delay_clock $clock]
  set_output_delay {*}$delay_clock -max [expr {$period * $io_share}] $ports
  set_output_delay {*}$delay_clock -min [expr {-$output_hold}] $ports
  set_load $port_load $ports
}

# EXCEPTIONS
# Every crossing goes through a synchronizer, a handshake or an async FIFO.
# Each path between two clocks is bounded by one period of the faster clock,
# from the launching flop or FIFO word to the first synchronizer stage or
# capture flop, with clock latency left out because the two trees are
# unrelated. The bound keeps the skew among the bits of a Gray pointer, and
# between a handshake word and its request, within a destination period. No
# clock group is set, because a group would override the bound.
dict for {launch launch_period} $clock_periods {
  dict for {capture capture_period} $clock_periods {
    if {$launch eq $capture} {
      continue
    }
    set_max_delay -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture] \
      [expr {min($launch_period, $capture_period)}]

    # The edges of two unrelated clocks have no fixed relation, so a hold
    # check between them means nothing.
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# wake_o of a variant top is cut from every clock but pclk. The clock
# generator takes it as a level through a synchronizer of its own, and the
# pclk output delay leaves no room for a crossing bound on its other parts.
set wake_ports [get_ports -quiet wake_o]
if {!$is_unit && [llength $wake_ports] == 1} {
  foreach clock [dict keys $clock_periods] {
    if {$clock ne "pclk"} {
      set_false_path -from [get_clocks $clock] -to $wake_ports
    }
  }
}

# RESET SYNCHRONIZER CLEARS
# A reset synchronizer is cleared asynchronously on purpose and releases its
# output through its own stages, so a recovery or removal check on its clear
# pins means nothing, and the paths to them are cut. Its flops are found by
# name in the flattened netlist: an instance whose name ends in sync holding
# a register named as in fy_reset_sync (chain_q or chain_d for the first
# stages, out_q or rst_no for the last, which Yosys may name after the
# output). crossings.tcl leaves out the same pins.
proc fy_reset_sync_clear_pins {} {
  set pins {}
  foreach pin [all_registers -async_pins] {
    set cell [get_full_name [get_cells -of_objects $pin]]
    if {[regexp {(^|[./])[^./]*sync[./](chain_q|chain_d|out_q|rst_no)(\\?\[[0-9]+\\?\])?(\$.*)?$} \
        $cell]} {
      lappend pins $pin
    }
  }
  return $pins
}

set reset_sync_clear_pins [fy_reset_sync_clear_pins]
puts "reset synchronizer clear pins cut: [llength $reset_sync_clear_pins]"
if {[llength $reset_sync_clear_pins] > 0} {
  set_false_path -to $reset_sync_clear_pins
}

# The variant tops take their resets straight from the system. Each is
# asserted asynchronously and released through a reset synchronizer in its
# own domain, so the reset inputs are not timed. The units take resets that
# are already synchronized, and those stay timed.
set system_resets [concat [get_ports -quiet {cresetn_i presetn_i aresetn_i rt_aresetn_i}] \
  [fy_bus_bits aresetn_i]]
if {[llength $system_resets] > 0} {
  set_false_path -from $system_resets
}
