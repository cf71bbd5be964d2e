# Flow table unit constraints, 450 MHz, times in picoseconds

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

# Only data pins are timed before placement, as in the top constraints
set_false_path -from [get_ports aresetn]
