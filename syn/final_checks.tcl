# Routing and corner slack after the final extraction

source [file join [file dirname [info script]] ram_hold.tcl]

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

# Worst slack in picoseconds at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup -max hold -min} {
    puts $summary "slack $corner $check [format %.1f [worst_slack $delay -corner $corner]]"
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
  }
}

# Compare the RAM pins with their slack on the global route estimate
report_ram_hold $::env(REPORTS_DIR)/6_ram_hold.rpt
