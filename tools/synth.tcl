# Synthesis at the slow corner

# Read words of the form name=value
array set option {
  top ""
  files ""
  include ""
  define ""
  sdc ""
  libs ""
  blackbox ""
  parameter ""
  focus ""
  threads 4
  netlist ""
  paths 400
  root .
  stages ""
  keep ""
  setup_uncertainty ""
}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: expected name=value, got '$word'"
  }
  set option([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach name {top files sdc libs netlist} {
  if {$option($name) eq ""} {
    error "synth.tcl: $name= is required"
  }
}

# Expand file lists, nested lists and include folders
proc expand_list {list_file root} {
  set sources {}
  set includes {}
  set handle [open $list_file]
  set words [regsub -all -line {(//|#).*$} [read $handle] ""]
  close $handle
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      lassign [expand_list [file join $root [lindex $words $index]] $root] more_sources more_includes
      lappend sources {*}$more_sources
      lappend includes {*}$more_includes
    } elseif {[string match +incdir+* $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} {
          lappend includes [file join $root $folder]
        }
      }
    } elseif {[string match -* $word] || [string match +* $word]} {
    } else {
      lappend sources [file join $root $word]
    }
    incr index
  }
  return [list $sources $includes]
}

set sources {}
set includes $option(include)
foreach word $option(files) {
  if {[file extension $word] eq ".f"} {
    lassign [expand_list $word [file normalize $option(root)]] more_sources more_includes
    lappend sources {*}$more_sources
    lappend includes {*}$more_includes
  } else {
    lappend sources $word
  }
}
set sources [lsort -unique $sources]
foreach source $sources {
  if {![file exists $source]} {
    error "synth.tcl: missing source $source"
  }
}
puts "synth: [llength $sources] source files for $option(top)"

# Read the cells, macros last
set_thread_count $option(threads)
set_design_rules -same_polarity
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $option(libs)

# Keep the named units as modules with the ports of the text
if {$option(keep) ne ""} {
  set_keep_hierarchy -in_place {*}$option(keep)
}

# Read and link the design
set read_words [list -top $option(top)]
foreach folder [lsort -unique $includes] {
  lappend read_words -include $folder
}
foreach name $option(define) {
  lappend read_words -define $name
}
foreach name $option(blackbox) {
  lappend read_words -blackbox $name
}
foreach setting $option(parameter) {
  if {$setting ne "-parameter"} {
    lappend read_words -parameter $setting
  }
}
read_rtl {*}$read_words {*}$sources
link_design $option(top)
read_sdc $option(sdc)

# Aim inside the clock when asked. The estimate that steers the build
# leaves some fan-out trees to layout, and the reports then time those
# paths up to about 120 ps later than the estimate did.
if {$option(setup_uncertainty) ne ""} {
  foreach clock [get_clocks *] {
    set_clock_uncertainty -setup $option(setup_uncertainty) $clock
  }
}

# Build buffer trees on wide fan-out here rather than leave them to layout.
# Without them the reports time a macro address or a forwarded counter word
# that drives 60 pins through one small cell, and miss by a nanosecond.
set_layout_estimate -figures {pin_trees 4}

# Build the netlist
puts "synth: building $option(top)"
set synth_words {-effort medium -goal balanced}
if {$option(stages) ne ""} {
  lappend synth_words -stages $option(stages)
}
synthesize {*}$synth_words

# Report timing, cells and area
puts "synth: reports"
puts "=== worst slack"
report_worst_slack -max -digits 1
puts "=== total negative slack"
report_tns -max -digits 1
puts "=== paths"
report_checks -group_path_count $option(paths) -digits 1
puts "=== endpoints"
report_checks -group_path_count 200000 -slack_max 200 -format end -digits 1
puts "=== cells"
report_cell_usage
puts "=== area"
report_design_area
puts "=== end"

# Report the paths into named pins
if {$option(focus) ne ""} {
  puts "synth: paths into $option(focus)"
  report_checks -to [get_pins $option(focus)]
}

write_netlist $option(netlist)
puts "synth: netlist in $option(netlist)"
