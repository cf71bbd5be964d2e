# Final slack and routing figures

set report_path [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $report_path w]

# Record setup and hold slack per corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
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
