# Reset paths after placement

# Tell whether any path from aresetn is timed
proc reset_paths_timed {} {
  set paths [find_timing_paths -from [get_ports aresetn] -path_delay max]
  return [expr {[llength $paths] > 0}]
}

# Time every path from aresetn from here on. Placement has buffered the
# reset net by now, so the first step here takes the false path of the top
# constraints out and reads the constraints of the paths from aresetn to
# the outputs. The later steps read the constraints that the step before
# them wrote, which hold both changes already.
if {[reset_paths_timed]} {
  puts "reset_paths: the paths from aresetn are timed already"
} else {
  unset_path_exceptions -from [get_ports aresetn]
  read_sdc $::env(PNR_RESET_SDC)
  if {![reset_paths_timed]} {
    error "reset_paths: no path from aresetn is timed"
  }
  puts "reset_paths: false path from aresetn removed, $::env(PNR_RESET_SDC) read"
}
