# Ardabil-SPC top constraints, times in picoseconds

# Clocks
# The port delays are given against a virtual copy of aclk with no source,
# so that a layout can move it to the clock tree's insertion delay. Until
# then both clocks are ideal and time the ports as aclk itself would.
create_clock -name aclk -period 2222 [get_ports aclk]
create_clock -name aclk_virtual -period 2222
set_clock_uncertainty -setup 60 [get_clocks {aclk aclk_virtual}]
set_clock_uncertainty -hold 20 [get_clocks {aclk aclk_virtual}]

# Port groups
set stream_in [get_ports {s_axis0_tdata* s_axis0_tkeep* s_axis0_tlast s_axis0_tuser s_axis0_tvalid s_axis1_tdata* s_axis1_tkeep* s_axis1_tlast s_axis1_tuser s_axis1_tvalid}]
set stream_ready [get_ports {s_axis0_tready s_axis1_tready}]
set stream_out [get_ports {m_axis0_t* m_axis1_t*}]
set log_out [get_ports {m_axis_log_tdata* m_axis_log_tkeep* m_axis_log_tlast m_axis_log_tvalid}]
set log_ready [get_ports m_axis_log_tready]
set axil_in [get_ports {s_axil_awaddr* s_axil_awprot* s_axil_awvalid s_axil_wdata* s_axil_wstrb* s_axil_wvalid s_axil_bready s_axil_araddr* s_axil_arprot* s_axil_arvalid s_axil_rready}]
set axil_out [get_ports {s_axil_awready s_axil_wready s_axil_bresp* s_axil_bvalid s_axil_arready s_axil_rdata* s_axil_rresp* s_axil_rvalid}]

# Packet streams
# The MACs launch and capture these beats from their own registers next to
# the block, so a quarter of the period is left to the wires on each side.
set_input_delay -clock aclk_virtual -max 550 $stream_in
set_input_delay -clock aclk_virtual -min 50 $stream_in
set_output_delay -clock aclk_virtual -max 550 $stream_ready
set_output_delay -clock aclk_virtual -min 0 $stream_ready
set_output_delay -clock aclk_virtual -max 550 $stream_out
set_output_delay -clock aclk_virtual -min 0 $stream_out

# Log stream
set_output_delay -clock aclk_virtual -max 550 $log_out
set_output_delay -clock aclk_virtual -min 0 $log_out
set_input_delay -clock aclk_virtual -max 550 $log_ready
set_input_delay -clock aclk_virtual -min 50 $log_ready

# Control port
# The AXI4-Lite interconnect decodes in front of the block, so its inputs
# arrive later than the stream beats.
set_input_delay -clock aclk_virtual -max 800 $axil_in
set_input_delay -clock aclk_virtual -min 50 $axil_in
set_output_delay -clock aclk_virtual -max 800 $axil_out
set_output_delay -clock aclk_virtual -min 0 $axil_out

# Interrupt
set_output_delay -clock aclk_virtual -max 800 [get_ports irq]
set_output_delay -clock aclk_virtual -min 0 [get_ports irq]

# Port drive and load
# Every input comes from a register or a small buffer of the MACs, the log
# sink or the AXI4-Lite interconnect beside the block, and is given the
# kit's BUFx2 as its driver instead of an ideal edge.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [concat $stream_in $log_ready $axil_in [get_ports aresetn]]

# Every output reaches the D pin of a register in the MACs, the log sink or
# the interconnect over a short wire. The load of 5 fF stands for one flop
# input (about 0.5 fF in this kit) and about 25 microns of signal wire
# (about 4.3 fF).
set_load 5 [concat $stream_ready $stream_out $log_out $axil_out [get_ports irq]]

# Reset
# Synthesis drives the synchronous reset into the units through an inverter
# pair and a few buffers sized without wires, and placement rebuilds that
# tree for its placed load. Synthesis and the layout steps up to placement
# therefore time data pins only, and the paths from aresetn are false here.
# The layout removes this exception at the clock tree step, reads the
# constraints of the paths from aresetn to the outputs (ard_top_reset.sdc
# beside this file), and signs off with every path from aresetn timed at
# both corners.
set_input_delay -clock aclk_virtual -max 550 [get_ports aresetn]
set_input_delay -clock aclk_virtual -min 50 [get_ports aresetn]
set_false_path -from [get_ports aresetn]
