# RAM macros and their hold slack

# Find the placed RAM macros
proc ram_macros {} {
  set macros {}
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock] && [string match fake* [$master getName]]} {
      lappend macros [get_cells [$inst getName]]
    }
  }
  return $macros
}

# Find the placed blocks of a unit laid out in parts
proc hard_blocks {} {
  set blocks {}
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock] && ![string match fake* [$master getName]]} {
      lappend blocks [get_cells [$inst getName]]
    }
  }
  return $blocks
}

# List the worst hold endpoints on the macros at each corner
proc report_ram_hold {path} {
  set macros [ram_macros]
  set report [open $path w]
  puts $report "RAM macros: [llength $macros]"
  close $report
  if {$macros eq ""} {
    return
  }
  foreach corner $::env(CORNERS) {
    set report [open $path a]
    puts $report "\nCorner $corner"
    close $report
    report_checks -path_delay min -corner $corner -to $macros -group_path_count 10 \
      -format end >> $path
  }
}
