// FIFO checker binding

`ifndef ARD_FIFO_SOURCE_STABLE
`define ARD_FIFO_SOURCE_STABLE 1'b1
`endif

bind ard_fifo ard_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .ADDR_W(ADDR_W),
    .CHECK_SOURCE_STABLE(`ARD_FIFO_SOURCE_STABLE)
) u_ard_fifo_chk (
    .clk    (clk),
    .aresetn(aresetn),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
