# Verdict unit constraints, 450 MHz, times in picoseconds

# Clock
create_clock -name aclk -period 2222 [get_ports aclk]
set_clock_uncertainty -setup 60 [get_clocks aclk]
set_clock_uncertainty -hold 20 [get_clocks aclk]

# The neighbours drive and take these ports from registers
set data_inputs [delete_from_list [all_inputs] [get_ports {aclk aresetn}]]
set_input_delay -clock aclk -max 150 $data_inputs
set_input_delay -clock aclk -min 40 $data_inputs
set_output_delay -clock aclk -max 150 [all_outputs]
set_output_delay -clock aclk -min 0 [all_outputs]

# The packet streams meet the block's own ports, as in the top constraints
set stream_in [get_ports {s_axis0_* s_axis1_* m_axis_log_tready}]
set_input_delay -clock aclk -max 550 $stream_in
set_input_delay -clock aclk -min 50 $stream_in
set stream_out [get_ports {m_axis0_* m_axis1_* m_axis_log_tdata* m_axis_log_tkeep* m_axis_log_tlast m_axis_log_tvalid}]
set_output_delay -clock aclk -max 550 $stream_out
set_output_delay -clock aclk -min 0 $stream_out

# Only data pins are timed before placement, as in the top constraints
set_false_path -from [get_ports aresetn]
