# Routing and corner slack after the final extraction

source [file join [file dirname [info script]] ram_hold.tcl]
source [file join [file dirname [info script]] reset_checks.tcl]

set summary [open $::env(REPORTS_DIR)/6_final_checks.rpt w]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"

# Count the clear pins, since a block may have none to time
set clear_pins [all_registers -async_pins]
puts $summary "clear_pins [llength $clear_pins]"

# Worst slack in picoseconds at each corner, the clear pins apart
foreach corner $::env(CORNERS) {
  foreach {check release delay} {setup recovery max hold removal min} {
    set data [data_slack $corner $delay]
    set async [async_slack $corner $delay]
    foreach {name slack} [list $check $data $release $async] {
      if {$slack ne "none"} {
        set slack [format %.1f $slack]
      }
      puts $summary "slack $corner $name $slack"
    }

    # Add a line that pnr_report.py refuses if neither figure is the worst slack
    set worst [worst_slack -$delay -corner $corner]
    set split [lsort -real [lsearch -all -inline -not [list $data $async] none]]
    if {$split eq "" || abs([lindex $split 0] - $worst) > 0.05} {
      puts $summary "split of $corner $delay slack misses the worst path: $worst"
    }
  }
}
close $summary

# Keep the worst paths for the designers
set path_file $::env(REPORTS_DIR)/6_corner_paths.rpt
close [open $path_file w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 3 >> $path_file
    report_checks -path_delay $delay -corner $corner -group_path_count 10 -format end \
      -from [all_registers] -to [all_registers] >> $path_file
    if {$clear_pins ne ""} {
      report_checks -path_delay $delay -corner $corner -group_path_count 10 -format end \
        -to $clear_pins >> $path_file
    }
  }
}

# Compare the RAM pins with their slack on the global route estimate
report_ram_hold $::env(REPORTS_DIR)/6_ram_hold.rpt
