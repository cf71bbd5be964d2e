# Pin placement of the reduced top

# Collect the ports that match any of the patterns
proc ports_matching {patterns} {
  set names {}
  foreach bterm [[ord::get_db_block] getBTerms] {
    set name [$bterm getName]
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend names $name
        break
      }
    }
  }
  return $names
}

# Give each packet port a side of its own
# Left to itself the placer put all stream pins, about 3,500, on one edge,
# where global routing overflowed once hold repair had padded the port
# paths. The log goes on top, the control port and the rest at the bottom.
set_io_pin_constraint -region left:* -pin_names [ports_matching {s_axis0_* m_axis0_*}]
set_io_pin_constraint -region right:* -pin_names [ports_matching {s_axis1_* m_axis1_*}]
set_io_pin_constraint -region top:* -pin_names [ports_matching {m_axis_log_*}]
set_io_pin_constraint -region bottom:* -pin_names [ports_matching {s_axil_* irq aclk aresetn}]
