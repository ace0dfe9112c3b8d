# Reset release and data slack

# Give the worst slack of some path ends, or none
proc worst_end_slack {ends} {
  set worst none
  foreach end $ends {
    set slack [get_property $end slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# Give the worst recovery (max) or removal (min) slack at one corner
proc async_slack {corner delay} {
  set pins [all_registers -async_pins]
  if {$pins eq ""} {
    return none
  }
  return [worst_end_slack [find_timing_paths -to $pins -path_delay $delay -corner $corner \
    -group_path_count 1]]
}

# Give the worst setup (max) or hold (min) slack at one corner. The
# asynchronous checks form a path group of their own, so the worst path of
# every other group ends at a data pin or an output.
proc data_slack {corner delay} {
  set async [dict create]
  foreach pin [all_registers -async_pins] {
    dict set async [get_full_name $pin] 1
  }
  set ends {}
  foreach end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
    if {![dict exists $async [get_full_name [get_property $end endpoint]]]} {
      lappend ends $end
    }
  }
  return [worst_end_slack $ends]
}

# Print the recovery and removal slack at each corner into the stage log
proc log_reset_slack {when} {
  set figures {}
  foreach corner $::env(CORNERS) {
    foreach {check delay} {recovery max removal min} {
      set slack [async_slack $corner $delay]
      if {$slack ne "none"} {
        set slack [format %.1f $slack]
      }
      lappend figures "$corner $check $slack"
    }
  }
  puts "Reset release $when: [join $figures {, }] (ps)"
}
