# Hold repair limits and RAM margin

source [file join [file dirname [info script]] ram_hold.tcl]
source [file join [file dirname [info script]] reset_checks.tcl]

# Raise the share of buffers that hold repair may insert. At the default of a
# fifth of the instances, hold repair in chd_fsync stopped at the limit after
# clock tree synthesis and again after global routing, and the routed layout
# missed hold at the fast corner by 3.4 ps.
#
# Derate the hold checks of the RAM macros while repair runs, so that their
# pins get a wider margin than the registers. In chd_cpr one of these pins
# lost 26 ps of hold slack or more from the last repair, on the global route
# estimate, to the extracted layout. The derate is taken off again before the
# stage writes its constraints, and chd.sdc sets no other derate, so removing
# all of them is safe.
#
# Derate the hold checks at the pins of a unit's blocks in the same way. In
# chd_fe a lane block's input kept 20 ps after the repair on the global route
# estimate and missed hold by 1.0 ps at the fast corner once routed.
#
# Print the recovery and removal slack before and after each repair, so that
# the stage log shows what the repair did at the clear pins. Hold repair takes
# a removal check as one of its own.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    log_reset_slack "before repair"
    set macros [ram_macros]
    set blocks [hard_blocks]
    if {$macros ne ""} {
      set_timing_derate -early -cell_check -data $::env(RAM_HOLD_DERATE) $macros
    }
    if {$blocks ne ""} {
      set_timing_derate -early -cell_check -data $::env(BLOCK_HOLD_DERATE) $blocks
    }
    try {
      flow_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
    } finally {
      if {$macros ne "" || $blocks ne ""} {
        unset_timing_derate
      }
    }
    log_reset_slack "after repair"
  }
}
