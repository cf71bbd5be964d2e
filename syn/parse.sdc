# Parser unit constraints, times in picoseconds

# Clock
create_clock -name aclk -period 2222 [get_ports aclk]
set_clock_uncertainty -setup 60 [get_clocks aclk]
set_clock_uncertainty -hold 20 [get_clocks aclk]

# Packet stream
# The parser takes its beats from the block's own input ports and drives
# tready straight out, so these keep the delays of the top constraints.
set stream_in [get_ports {s_axis_tdata* s_axis_tkeep* s_axis_tlast s_axis_tuser s_axis_tvalid}]
set_input_delay -clock aclk -max 550 $stream_in
set_input_delay -clock aclk -min 50 $stream_in
set_output_delay -clock aclk -max 550 [get_ports s_axis_tready]
set_output_delay -clock aclk -min 0 [get_ports s_axis_tready]

# Key to the slot queue
# The valid bit decides the push and drives the write enables of 418-bit
# queue entries, so it keeps 700 ps for that logic and its buffer tree.
# The key bits pass one multiplexer before the entry registers.
set_output_delay -clock aclk -max 700 [get_ports key_valid]
set_output_delay -clock aclk -min 0 [get_ports key_valid]
set_output_delay -clock aclk -max 300 [get_ports key_data*]
set_output_delay -clock aclk -min 0 [get_ports key_data*]

# Reset
# Only data pins are timed before placement, as in the top constraints.
set_input_delay -clock aclk -max 550 [get_ports aresetn]
set_input_delay -clock aclk -min 50 [get_ports aresetn]
set_false_path -from [get_ports aresetn]
