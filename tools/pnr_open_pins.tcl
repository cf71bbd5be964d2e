# Open input pins of a netlist

# Read words of the form name=value
array set option {
  top ""
  netlist ""
  libs ""
  show 20
}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "pnr_open_pins.tcl: expected name=value, got '$word'"
  }
  set option([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach name {top netlist libs} {
  if {$option($name) eq ""} {
    error "pnr_open_pins.tcl: $name= is required"
  }
}

# Read the cells and macros as boxes with the pin directions of their
# libraries, and keep every module of the netlist with its own ports
read_liberty {*}$option(libs)
read_rtl -top $option(top) $option(netlist)
set_keep_hierarchy -all
link_design $option(top)

# List every input of a cell, macro or module instance that has no net. A
# unit input that the unit never reads counts too, since lint passes it.
set inputs 0
set open 0
foreach pin [get_pins -hierarchical * -filter "direction==input"] {
  incr inputs
  if {[$pin net] eq "NULL"} {
    if {$open < $option(show)} {
      puts "open_pins: [get_full_name $pin] is open"
    }
    incr open
  }
}
puts "open_pins: $open of $inputs inputs open"
if {$open > 0} {
  exit 1
}
