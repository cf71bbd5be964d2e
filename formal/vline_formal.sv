// Delay line formal harness

`include "ard_defs.vh"

module vline_formal (
    input logic                   clk,
    input logic                   reset_request,
    input logic                   track,
    input logic [`ARD_DATA_W-1:0] s_data,
    input logic [`ARD_KEEP_W-1:0] s_keep,
    input logic                   s_last,
    input logic                   s_user,
    input logic                   s_valid,
    input logic                   vd_valid,
    input logic [ `ARD_SEQ_W-1:0] vd_seq,
    input logic [  `ARD_VD_W-1:0] vd_data,
    input logic                   ovr_valid,
    input logic [ `ARD_SEQ_W-1:0] ovr_seq
);

  // Reset in the first cycle, and again whenever asked
  logic started = 1'b0;
  logic aresetn;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign aresetn = started && !reset_request;

  logic [`ARD_DATA_W-1:0] m_data;
  logic [`ARD_KEEP_W-1:0] m_keep;
  logic                   m_last;
  logic                   m_user;
  logic                   m_valid;
  logic                   exit_valid;
  logic                   exit_first;
  logic                   exit_last;
  logic [  `ARD_VD_W-1:0] exit_verdict;
  logic [ `ARD_SEQ_W-1:0] exit_seq;
  logic [           31:0] exit_length;
  logic                   stat_rx;
  logic                   stat_fwd;
  logic                   stat_drop;
  logic                   stat_macerr;

  ard_verdict_port u_port (
      .aclk         (clk),
      .aresetn      (aresetn),
      .s_axis_tdata (s_data),
      .s_axis_tkeep (s_keep),
      .s_axis_tlast (s_last),
      .s_axis_tuser (s_user),
      .s_axis_tvalid(s_valid),
      .m_axis_tdata (m_data),
      .m_axis_tkeep (m_keep),
      .m_axis_tlast (m_last),
      .m_axis_tuser (m_user),
      .m_axis_tvalid(m_valid),
      .vd_valid     (vd_valid),
      .vd_seq       (vd_seq),
      .vd_data      (vd_data),
      .ovr_valid    (ovr_valid),
      .ovr_seq      (ovr_seq),
      .exit_valid   (exit_valid),
      .exit_first   (exit_first),
      .exit_last    (exit_last),
      .exit_verdict (exit_verdict),
      .exit_seq     (exit_seq),
      .exit_length  (exit_length),
      .stat_rx      (stat_rx),
      .stat_fwd     (stat_fwd),
      .stat_drop    (stat_drop),
      .stat_macerr  (stat_macerr)
  );

  ard_verdict_line_chk u_line_chk (
      .clk       (clk),
      .aresetn   (aresetn),
      .track     (track),
      .s_valid   (s_valid),
      .s_data    (s_data),
      .s_keep    (s_keep),
      .s_last    (s_last),
      .s_user    (s_user),
      .exit_valid(exit_valid),
      .exit_data (m_data),
      .exit_keep (m_keep),
      .exit_last (exit_last),
      .exit_user (m_user)
  );

  // Helper invariants for the induction step. They tie the tracked cycle to
  // its word in the delay line RAM and to the read registers behind it, and
  // the read enable to the cycles since reset.
  localparam int LAG = `ARD_L - 3;
  localparam int AGE_W = $clog2(`ARD_L + 1);
  localparam int WORD_W = `ARD_DATA_W + `ARD_KEEP_W + 3;

  logic              start;
  logic [       6:0] track_addr_reg;
  logic [ AGE_W-1:0] age;
  logic [ AGE_W-1:0] since_reset;
  logic [WORD_W-1:0] word;
  logic [WORD_W-1:0] beat;
  logic              tracking;

  assign start = aresetn && track && (!u_line_chk.tracking_reg || u_line_chk.due);
  assign tracking = aresetn && u_line_chk.tracking_reg;
  assign age = u_line_chk.age_reg;
  assign since_reset = u_line_chk.since_reset_reg;
  assign word = {u_line_chk.tracked_beat_reg, u_line_chk.tracked_valid_reg};
  assign beat = {
    u_port.beat_user_reg,
    u_port.beat_last_reg,
    u_port.beat_keep_reg,
    u_port.beat_data_reg,
    u_port.beat_valid_reg
  };

  // Address the tracked cycle was written to
  always_ff @(posedge clk) begin
    if (start) begin
      track_addr_reg <= u_port.wr_ptr_reg;
    end
  end

  always_comb begin
    // Read side against the cycles since reset
    if (aresetn) begin
      assert (since_reset <= AGE_W'(`ARD_L));
      assert (u_port.warm_reg == (since_reset < AGE_W'(LAG) ? 7'(since_reset) : 7'(LAG)));
      assert (u_port.read_live_reg == (since_reset > AGE_W'(LAG)));
      assert (!u_port.beat_valid_reg || since_reset > AGE_W'(LAG + 1));
      assert (!u_port.out_beat_reg || since_reset > AGE_W'(LAG + 2));
    end
    // Tracked word in the RAM, then in the read registers
    if (tracking) begin
      assert (age >= AGE_W'(1) && age <= since_reset);
      assert (u_port.wr_ptr_reg == track_addr_reg + 7'(age));
      assert (u_port.u_line.g_flops.mem_reg[track_addr_reg] == word);
      if (age == AGE_W'(LAG + 1)) begin
        assert (u_port.u_line.g_flops.rd_data_reg == word);
      end
      if (age == AGE_W'(LAG + 2)) begin
        assert (beat == word);
      end
    end
  end

endmodule
