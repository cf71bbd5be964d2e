// FIFO tracked-word checker binding

bind ard_fifo ard_fifo_track_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ard_fifo_track_chk (
    .clk    (clk),
    .aresetn(aresetn),
    .track  (1'b1),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
