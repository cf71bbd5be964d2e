# Kept unit modules

# Keep the ports of the unit modules through every step. The setting is
# stored in the design, so the first step sets it for all that follow.
puts "keep_modules: unit ports kept as they are"
set_opt_config -keep_module_ports 1
report_opt_config
set block [ord::get_db_block]

# Mark the drivers of unit outputs that nothing reads. The stock flow
# removes every cell whose output reaches no load right after this hook,
# and it would leave such ports, and the unit inputs on the other side,
# without a driver. The marks stay for the whole flow, so that no later
# step removes these cells either.
set keep_ports 0
set keep_drivers {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getBTermCount] > 0} {
    continue
  }
  set drivers {}
  set loads 0
  foreach iterm [$net getITerms] {
    if {[$iterm getIoType] eq "OUTPUT"} {
      lappend drivers $iterm
    } else {
      incr loads
    }
  }
  if {$loads > 0 || [llength $drivers] == 0} {
    continue
  }

  # Keep only the drivers of nets that reach a module port
  set port 0
  foreach iterm $drivers {
    set modnet [$iterm getModNet]
    if {$modnet ne "NULL" && ([llength [$modnet getModBTerms]] > 0 || [llength [$modnet getModITerms]] > 0)} {
      set port 1
    }
  }
  if {!$port} {
    continue
  }
  incr keep_ports
  foreach iterm $drivers {
    lappend keep_drivers [get_cells [[$iterm getInst] getName]]
  }
}

# Keep the marked drivers
if {[llength $keep_drivers] > 0} {
  set_dont_touch $keep_drivers
}
puts "keep_modules: $keep_ports unread unit output bits, [llength $keep_drivers] drivers kept"

# Mark every net that reaches a unit input that nothing inside the unit
# reads. A repair that buffers such a net moves its driver and its loads to
# a new net and leaves the old one on the unread pin with no driver, which
# the routed netlist then holds. Nets from a top port are left out, because
# a port stays on its net, and they carry the clock and the reset.
set unread_pins 0
set unread_nets [dict create]
foreach modinst [$block getModInsts] {
  foreach moditerm [$modinst getModITerms] {
    set port [$moditerm getChildModBTerm]
    if {$port eq "NULL" || [$port getIoType] ne "INPUT"} {
      continue
    }
    set inner [$port getModNet]
    if {$inner ne "NULL" && ([llength [$inner getITerms]] > 0 || [llength [$inner getModITerms]] > 0
        || [llength [$inner getModBTerms]] > 1)} {
      continue
    }
    set outer [$moditerm getModNet]
    if {$outer eq "NULL"} {
      continue
    }
    set net [$outer findRelatedNet]
    if {$net eq "NULL" || [$net isSpecial] || [$net getBTermCount] > 0} {
      continue
    }
    incr unread_pins
    dict set unread_nets [$net getName] $net
  }
}

# Keep the marked nets, and show the one with the most loads
set widest 0
set widest_name none
dict for {name net} $unread_nets {
  $net setDoNotTouch 1
  set loads [expr {[$net getITermCount] - 1}]
  if {$loads > $widest} {
    set widest $loads
    set widest_name $name
  }
}
puts "keep_modules: $unread_pins unread unit input bits, [dict size $unread_nets] nets kept,\
  at most $widest loads ($widest_name)"
