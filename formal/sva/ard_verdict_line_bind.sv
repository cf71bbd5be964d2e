// Delay line tracked-beat checker binding

bind ard_verdict_port ard_verdict_line_chk u_ard_verdict_line_chk (
    .clk       (aclk),
    .aresetn   (aresetn),
    .track     (1'b1),
    .s_valid   (s_axis_tvalid),
    .s_data    (s_axis_tdata),
    .s_keep    (s_axis_tkeep),
    .s_last    (s_axis_tlast),
    .s_user    (s_axis_tuser),
    .exit_valid(exit_valid),
    .exit_data (m_axis_tdata),
    .exit_keep (m_axis_tkeep),
    .exit_last (exit_last),
    .exit_user (m_axis_tuser)
);
