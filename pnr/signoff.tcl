# Final slack and routing figures

set report_path [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $report_path w]
set load_port m_axis0_tvalid
set drive_port s_axis0_tvalid

# Run a report into a string
proc report_text {args} {
  set handle [file tempfile text_path signoff.txt]
  close $handle
  {*}$args > $text_path
  set handle [open $text_path]
  set text [read $handle]
  close $handle
  file delete $text_path
  return $text
}

# Find the worst slack of the paths from aresetn, or none
proc reset_slack {corner delay} {
  set worst none
  foreach path [find_timing_paths -from [get_ports aresetn] -path_delay $delay \
      -corner $corner -group_path_count 1 -endpoint_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq "none"} {
    return none
  }
  return [format %.1f $worst]
}

foreach corner $::env(CORNERS) {
  # Record setup and hold slack
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]

  # Record the paths from the reset port
  puts $report "reset $corner setup [reset_slack $corner max] hold [reset_slack $corner min]"

  # Record the load on an output port as the net report gives it
  set net [get_full_name [get_nets -of_objects [get_ports $load_port]]]
  set text [report_text report_net -corner $corner $net]
  set load none
  regexp -line "^\\s*$load_port output port\\s+\\S*\\s*(\[0-9.\]+)" $text -> load
  puts $report "load $corner $load_port $load"

  # Record the slew of an input port at the start of its path
  set text [report_text report_checks -from [get_ports $drive_port] -path_delay max \
    -corner $corner -fields {slew} -format full]
  set slew none
  regexp -line "^\\s*(\[0-9.\]+)\\s+\[0-9.\]+\\s+\[0-9.\]+ \[\\^v\] $drive_port \\(in\\)\\s*$" $text -> slew
  puts $report "slew $corner $drive_port $slew"
}

# Count signal and clock nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

close $report
puts "sign-off figures written to $report_path"
