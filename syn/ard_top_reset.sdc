# Ardabil-SPC paths from aresetn to the outputs, times in picoseconds

# The layout reads this file once placement has buffered the reset net and
# the false path from aresetn of the top constraints is removed.

# aresetn gates the stream and control handshakes on their way to the
# outputs, so that no port takes a transfer in reset and every port takes
# one in the first cycle after it. Such a path runs from the register that
# drives aresetn beside the block to the register of the MAC, log sink or
# interconnect that takes the output, both on aclk next to the block, so
# the clock tree's latency cancels out of it. The layout gives a virtual
# clock one latency for every corner, from the soonest arrival at the fast
# corner to the latest at the slow one, and would charge that spread twice
# to a path from one port to another. These paths are therefore timed
# without clock latency, against the period less the setup uncertainty of
# the top constraints (2,222 - 60 ps) and the hold uncertainty (20 ps), with
# the ports' input and output delays on both sides.
set_max_delay 2162 -ignore_clock_latency -from [get_ports aresetn] -to [all_outputs]
set_min_delay 20 -ignore_clock_latency -from [get_ports aresetn] -to [all_outputs]
