// FIFO formal harness

module fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4,
    parameter int FLOP_MAX_BITS = 4096,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic             clk,
    input logic             reset_request,
    input logic             track,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready
);

  // Reset in the first cycle, and again whenever asked
  logic started = 1'b0;
  logic aresetn;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign aresetn = started && !reset_request;

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;
  logic [ ADDR_W:0] count;

  ard_fifo #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .ADDR_W       (ADDR_W),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_fifo (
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

  ard_fifo_track_chk #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_track_chk (
      .clk    (clk),
      .aresetn(aresetn),
      .track  (track),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

endmodule
