# HOLD BUFFER BUDGET
# The input ports are timed from 50 ps after the ideal clock edge, so an input
# that goes straight to a register misses hold by most of the clock tree's
# insertion delay (over 100 ps at the slow corner) and takes several hold
# buffers. The resizer stops at a buffer count of a fifth of the cells, which
# the wide table inputs of fy_fsw exceed, so the timing repair after clock tree
# synthesis and after global routing may add up to half.
set ::fy_repair_buffer_percent 50

if {[info commands fy_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper fy_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    fy_flow_repair_timing_helper -max_buffer_percent $::fy_repair_buffer_percent {*}$args
  }
}
