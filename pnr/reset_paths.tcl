# Reset paths after placement

# Look for the exception in the constraints that this step read
proc reset_exception_present {} {
  set handle [file tempfile sdc_path reset_paths.sdc]
  close $handle
  write_sdc -no_timestamp $sdc_path
  set handle [open $sdc_path]
  set text [read $handle]
  close $handle
  file delete $sdc_path
  return [regexp {set_false_path\s*\\?\s*-from \[get_ports \{?aresetn\}?\]} $text]
}

# Time every path from aresetn from here on. Placement has buffered the
# reset net by now. The later steps read the constraints that the previous
# step wrote, and the exception is taken back at each of them all the same.
set present [reset_exception_present]
unset_path_exceptions -from [get_ports aresetn]
if {[reset_exception_present]} {
  error "reset_paths: the false path from aresetn is still set"
}
if {$present} {
  puts "reset_paths: false path from aresetn removed, its paths are timed"
} else {
  puts "reset_paths: no false path from aresetn left to remove"
}
