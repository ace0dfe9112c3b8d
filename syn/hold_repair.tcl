# Hold repair buffer limit

# Raise the share of buffers that hold repair may insert. At the default of a
# fifth of the instances, hold repair in chd_fsync stopped at the limit after
# clock tree synthesis and again after global routing, and the routed layout
# missed hold at the fast corner by 3.4 ps.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
  }
}
