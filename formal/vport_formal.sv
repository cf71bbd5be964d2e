// Verdict port formal harness

`include "ard_defs.vh"

module vport_formal #(
    parameter string CHECK = "merge"
) (
    input logic                   clk,
    input logic                   reset_request,
    input logic [`ARD_DATA_W-1:0] s_data,
    input logic [`ARD_KEEP_W-1:0] s_keep,
    input logic                   s_last,
    input logic                   s_user,
    input logic                   s_valid,
    input logic                   vd_valid,
    input logic [ `ARD_SEQ_W-1:0] vd_seq,
    input logic [  `ARD_VD_W-1:0] vd_data,
    input logic                   ovr_valid,
    input logic [ `ARD_SEQ_W-1:0] ovr_seq,
    input logic                   desc_valid,
    input logic [  `ARD_DS_W-1:0] desc_data,
    input logic                   frame_valid,
    input logic [            1:0] frame_beats,
    input logic [`ARD_DATA_W-1:0] frame_data0,
    input logic [`ARD_DATA_W-1:0] frame_data1,
    input logic [`ARD_KEEP_W-1:0] frame_keep_last,
    input logic [            6:0] frame_bytes,
    input logic [           15:0] link_rate,
    input logic [           15:0] link_slack,
    input logic                   track,
    input logic [ `ARD_SEQ_W-1:0] tracked_seq_start
);

  // Reset in the first cycle, and again whenever asked
  logic started = 1'b0;
  logic aresetn;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign aresetn = started && !reset_request;

  logic [     `ARD_DATA_W-1:0] m_data;
  logic [     `ARD_KEEP_W-1:0] m_keep;
  logic                        m_last;
  logic                        m_user;
  logic                        m_valid;
  logic                        exit_valid;
  logic                        exit_first;
  logic                        exit_last;
  logic [`ARD_VD_MARK_LSB-1:0] exit_verdict;
  logic [      `ARD_SEQ_W-1:0] exit_seq;
  logic [                31:0] exit_length;
  logic                        stat_rx;
  logic                        stat_fwd;
  logic                        stat_drop;
  logic                        stat_macerr;
  logic                        stat_gen_sent;
  logic                        gen_frame_a;
  logic                        gen_frame_b;
  logic [       `ARD_GR_W-2:0] gen_request;
  logic                        frame_pop;
  logic [       `ARD_VD_W-1:0] vd_written;

  // Write every verdict with XLATE clear for the line proof. A translated
  // beat changes by design, and the translation proof covers it from the end
  // of the line.
  always_comb begin
    vd_written = vd_data;
    if (CHECK == "line") begin
      vd_written[`ARD_VD_XLATE_LSB] = 1'b0;
    end
  end

  ard_verdict_port u_port (
      .aclk           (clk),
      .aresetn        (aresetn),
      .s_axis_tdata   (s_data),
      .s_axis_tkeep   (s_keep),
      .s_axis_tlast   (s_last),
      .s_axis_tuser   (s_user),
      .s_axis_tvalid  (s_valid),
      .m_axis_tdata   (m_data),
      .m_axis_tkeep   (m_keep),
      .m_axis_tlast   (m_last),
      .m_axis_tuser   (m_user),
      .m_axis_tvalid  (m_valid),
      .vd_valid       (vd_valid),
      .vd_seq         (vd_seq),
      .vd_data        (vd_written),
      .ovr_valid      (ovr_valid),
      .ovr_seq        (ovr_seq),
      .desc_valid     (desc_valid),
      .desc_data      (desc_data),
      .gen_frame_a    (gen_frame_a),
      .gen_frame_b    (gen_frame_b),
      .gen_request    (gen_request),
      .frame_valid    (frame_valid),
      .frame_pop      (frame_pop),
      .frame_beats    (frame_beats),
      .frame_data0    (frame_data0),
      .frame_data1    (frame_data1),
      .frame_keep_last(frame_keep_last),
      .frame_bytes    (frame_bytes),
      .link_rate      (link_rate),
      .link_slack     (link_slack),
      .exit_valid     (exit_valid),
      .exit_first     (exit_first),
      .exit_last      (exit_last),
      .exit_verdict   (exit_verdict),
      .exit_seq       (exit_seq),
      .exit_length    (exit_length),
      .stat_rx        (stat_rx),
      .stat_fwd       (stat_fwd),
      .stat_drop      (stat_drop),
      .stat_macerr    (stat_macerr),
      .stat_gen_sent  (stat_gen_sent)
  );

  // Prove the delay line, the verdict ring, the translation rewrite or the
  // output merge with its cover points
  generate
    if (CHECK == "line") begin : g_line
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
      // its word in the delay line RAM and to the stages behind it, the read
      // enable to the cycles since reset, and keep the rewrite idle.
      localparam int LAG = `ARD_L - 2 - `ARD_VP_LEAD;
      localparam int AGE_W = $clog2(`ARD_L + 1);
      localparam int WORD_W = `ARD_DATA_W + `ARD_KEEP_W + 3;

      logic                       start;
      logic [                6:0] track_addr_reg;
      logic [          AGE_W-1:0] age;
      logic [          AGE_W-1:0] since_reset;
      logic [         WORD_W-1:0] word;
      logic [         WORD_W-1:0] beat;
      logic [         WORD_W-1:0] look;
      logic [         WORD_W-1:0] select;
      logic [         WORD_W-1:0] rewrite;
      logic                       tracking;
      logic [`ARD_RING_DEPTH-1:0] ring_xlate;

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
      assign look = {
        u_port.a_user_reg,
        u_port.a_last_reg,
        u_port.a_keep_reg,
        u_port.a_data_reg,
        u_port.a_valid_reg
      };
      assign select = {
        u_port.b_user_reg,
        u_port.b_last_reg,
        u_port.b_keep_reg,
        u_port.u_xlate.data_reg,
        u_port.b_valid_reg
      };
      assign rewrite = {
        u_port.c_user_reg, u_port.c_last_reg, u_port.c_keep_reg, u_port.c_data, u_port.c_valid_reg
      };

      // Gather the XLATE bit of every ring entry
      always_comb begin
        for (int entry = 0; entry < `ARD_RING_DEPTH; entry++) begin
          ring_xlate[entry] = u_port.ring_flat[entry*`ARD_VD_W+`ARD_VD_XLATE_LSB];
        end
      end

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
          assert (!u_port.a_valid_reg || since_reset > AGE_W'(LAG + 2));
          assert (!u_port.b_valid_reg || since_reset > AGE_W'(LAG + 3));
          assert (!u_port.c_valid_reg || since_reset > AGE_W'(LAG + 4));
          assert (!u_port.out_beat_reg || since_reset > AGE_W'(LAG + 5));
        end
        // No verdict in reach of the rewrite has XLATE set
        if (aresetn && started) begin
          assert ((u_port.ring_valid_reg & ring_xlate) == '0);
          assert (!u_port.in_packet_reg || !u_port.a_verdict_reg[`ARD_VD_XLATE_LSB]);
          assert (!u_port.a_valid_reg || !u_port.a_verdict_reg[`ARD_VD_XLATE_LSB]);
          assert (!u_port.b_valid_reg || (u_port.u_xlate.field_hit_reg == '0 && u_port.u_xlate.csum_hit_reg == '0));
        end
        // Tracked word in the RAM, then in each stage behind it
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
          if (age == AGE_W'(LAG + 3)) begin
            assert (look == word);
          end
          if (age == AGE_W'(LAG + 4)) begin
            assert (select == word);
          end
          if (age == AGE_W'(LAG + 5)) begin
            assert (rewrite == word);
          end
        end
      end
    end else if (CHECK == "ring") begin : g_ring
      // Take the tracked sequence number in the first cycle and hold it
      logic [`ARD_SEQ_W-1:0] tracked_seq_reg;

      always_ff @(posedge clk) begin
        if (!started) begin
          tracked_seq_reg <= tracked_seq_start;
        end
      end

      ard_verdict_ring_chk u_ring_chk (
          .clk         (clk),
          .aresetn     (aresetn),
          .tracked_seq (tracked_seq_reg),
          .vd_valid    (vd_valid),
          .vd_seq      (vd_seq),
          .vd_data     (vd_data),
          .ovr_valid   (ovr_valid),
          .ovr_seq     (ovr_seq),
          .lookup      (u_port.first),
          .lookup_seq  (u_port.next_seq_reg),
          .look_verdict(u_port.a_verdict_reg),
          .exit_valid  (exit_valid),
          .exit_first  (exit_first),
          .exit_seq    (exit_seq),
          .exit_verdict(exit_verdict)
      );

      // Helper invariants for the induction step. They tie the checker's record
      // of the tracked entry and its count of packets out to the ring and to the
      // first beats between the lookup and the output.
      localparam int EXIT_W = `ARD_VD_MARK_LSB;

      logic [ `ARD_VD_W-1:0] tracked_word;
      logic [`ARD_SEQ_W-1:0] firsts_a;
      logic [`ARD_SEQ_W-1:0] firsts_b;
      logic [`ARD_SEQ_W-1:0] firsts_c;
      logic [`ARD_SEQ_W-1:0] firsts_out;

      assign tracked_word = u_port.ring_flat[tracked_seq_reg*`ARD_VD_W+:`ARD_VD_W];
      assign firsts_a = `ARD_SEQ_W'(u_port.a_first_reg);
      assign firsts_b = firsts_a + `ARD_SEQ_W'(u_port.b_first_reg);
      assign firsts_c = firsts_b + `ARD_SEQ_W'(u_port.c_first_reg);
      assign firsts_out = firsts_c + `ARD_SEQ_W'(u_port.out_first_reg);

      always_comb begin
        if (aresetn && started) begin
          assert (u_port.ring_valid_reg[tracked_seq_reg] == u_ring_chk.written_reg);
          assert (!u_ring_chk.written_reg || tracked_word == u_ring_chk.word_reg);
          assert (u_port.next_seq_reg == u_ring_chk.next_exit_seq_reg + firsts_out);
          assert (!u_port.a_first_reg || u_port.a_valid_reg);
          assert (!u_port.b_first_reg || u_port.b_valid_reg);
          assert (!u_port.c_first_reg || u_port.c_valid_reg);
          assert (!u_port.out_first_reg || u_port.out_beat_reg);
          assert (!u_port.a_first_reg || u_port.a_seq_reg + 1'b1 == u_port.next_seq_reg);
          assert (!u_port.b_first_reg || u_port.b_seq_reg + 1'b1 + firsts_a == u_port.next_seq_reg);
          assert (!u_port.c_first_reg || u_port.c_seq_reg + 1'b1 + firsts_b == u_port.next_seq_reg);
          assert (!u_port.out_first_reg ||
                  u_port.exit_seq_reg + 1'b1 + firsts_c == u_port.next_seq_reg);
          if (u_ring_chk.pending_reg[0]) begin
            assert (u_port.a_first_reg && u_port.a_seq_reg == tracked_seq_reg);
          end
          if (u_ring_chk.pending_reg[1]) begin
            assert (u_port.b_first_reg && u_port.b_seq_reg == tracked_seq_reg);
            assert (u_port.b_verdict_reg == u_ring_chk.expected_reg[EXIT_W-1:0]);
          end
          if (u_ring_chk.pending_reg[2]) begin
            assert (u_port.c_first_reg && u_port.c_seq_reg == tracked_seq_reg);
            assert (u_port.c_verdict_reg == u_ring_chk.expected_reg[EXIT_W-1:0]);
          end
          if (u_ring_chk.pending_reg[3]) begin
            assert (u_port.out_first_reg && u_port.exit_seq_reg == tracked_seq_reg);
            assert (u_port.verdict_reg == u_ring_chk.expected_reg[EXIT_W-1:0]);
          end
        end
      end
    end else if (CHECK == "xlate") begin : g_xlate
      ard_verdict_xlate_chk u_xlate_chk (
          .clk           (clk),
          .aresetn       (aresetn),
          .line_valid    (u_port.beat_valid_reg),
          .line_data     (u_port.beat_data_reg),
          .line_keep     (u_port.beat_keep_reg),
          .line_last     (u_port.beat_last_reg),
          .line_user     (u_port.beat_user_reg),
          .lookup_verdict(u_port.verdict_now),
          .exit_valid    (exit_valid),
          .m_valid       (m_valid),
          .m_data        (m_data),
          .m_keep        (m_keep),
          .m_last        (m_last),
          .m_user        (m_user)
      );

      // Helper invariants for the induction step. They tie the checker's
      // framing, beat number and verdict to those of the lookup stage.
      logic [3:0] number_last;

      assign number_last = u_xlate_chk.number_reg - 1'b1;

      always_comb begin
        if (aresetn && started) begin
          assert (u_xlate_chk.in_packet_reg == u_port.in_packet_reg);
          if (u_port.in_packet_reg) begin
            assert (u_xlate_chk.number_reg != '0);
            assert (u_port.a_index_reg == (number_last > 4'd7 ? 3'd7 : number_last[2:0]));
            assert (u_port.a_verdict_reg == u_xlate_chk.verdict_reg);
          end
        end
      end
    end else if (CHECK == "merge") begin : g_merge
      ard_verdict_merge_chk u_merge_chk (
          .clk         (clk),
          .aresetn     (aresetn),
          .exit_valid  (exit_valid),
          .exit_last   (exit_last),
          .exit_forward(exit_verdict[`ARD_VD_FWD_LSB]),
          .gen_valid   (u_port.out_gen_reg),
          .m_valid     (m_valid),
          .m_last      (m_last),
          .m_user      (m_user)
      );

      // Helper invariants for the induction step. They tie the checker's open
      // frames to the merge state of the port.
      always_comb begin
        if (aresetn && started) begin
          assert (u_port.open_reg == (u_port.out_beat_reg ? !u_port.out_last_reg :
                                    u_merge_chk.line_open_reg));
          assert (u_port.gen_second_reg == (u_port.out_gen_reg && !u_port.out_last_reg));
        end
      end

      // Reach a two-beat generated frame, and a generated beat right after the
      // last beat of a forwarded frame, which needs the line to be warm
      logic after_frame_reg = 1'b0;

      always_ff @(posedge clk) begin
        after_frame_reg <= aresetn && exit_valid && m_valid && m_last;
      end

      c_gen_two_beats :
      cover property (@(posedge clk) aresetn && u_port.out_gen_reg && u_port.gen_second_reg);

      c_gen_after_frame :
      cover property (@(posedge clk) aresetn && after_frame_reg && u_port.out_gen_reg);
    end else begin : g_unknown
      $error("vport_formal: unknown CHECK %s", CHECK);
    end
  endgenerate

endmodule
