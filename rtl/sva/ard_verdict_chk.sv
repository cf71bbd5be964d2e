// Verdict unit checker

`include "ard_defs.vh"
`include "sva/ard_since_reset.svh"

module ard_verdict_chk (
    input logic                             clk,
    input logic                             aresetn,
    input logic [                      1:0] s_valid,
    input logic [          `ARD_DATA_W-1:0] s0_data,
    input logic [          `ARD_KEEP_W-1:0] s0_keep,
    input logic                             s0_last,
    input logic                             s0_user,
    input logic [          `ARD_DATA_W-1:0] s1_data,
    input logic [          `ARD_KEEP_W-1:0] s1_keep,
    input logic                             s1_last,
    input logic                             s1_user,
    input logic [                      1:0] m_valid,
    input logic [          `ARD_DATA_W-1:0] m0_data,
    input logic [          `ARD_KEEP_W-1:0] m0_keep,
    input logic                             m0_last,
    input logic                             m0_user,
    input logic [          `ARD_DATA_W-1:0] m1_data,
    input logic [          `ARD_KEEP_W-1:0] m1_keep,
    input logic                             m1_last,
    input logic                             m1_user,
    input logic [          `ARD_DATA_W-1:0] log_data,
    input logic [          `ARD_KEEP_W-1:0] log_keep,
    input logic                             log_last,
    input logic                             log_valid,
    input logic                             log_ready,
    input logic                             vd_valid,
    input logic                             vd_port,
    input logic [           `ARD_SEQ_W-1:0] vd_seq,
    input logic [            `ARD_VD_W-1:0] vd_data,
    input logic                             desc_valid,
    input logic                             desc_port,
    input logic [                      1:0] desc_ready,
    input logic [                      1:0] mark_read,
    input logic [                      1:0] desc_head_valid,
    input logic [                      1:0] desc_pop,
    input logic [$clog2(`ARD_DESC_DEPTH):0] desc_count0,
    input logic [$clog2(`ARD_DESC_DEPTH):0] desc_count1,
    input logic [      `ARD_RING_DEPTH-1:0] ring0_mark,
    input logic [      `ARD_RING_DEPTH-1:0] ring1_mark,
    input logic [                      1:0] m_gen,
    input logic [            `ARD_VD_W-1:0] look0_verdict,
    input logic [            `ARD_VD_W-1:0] look1_verdict,
    input logic [                 2*16-1:0] link_rate,
    input logic [                 2*16-1:0] link_slack,
    input logic [                      1:0] frame_valid,
    input logic [                      1:0] frame_pop,
    input logic [                      3:0] gen_frames0,
    input logic [                      3:0] gen_frames1,
    input logic [                      3:0] gen_waiting0,
    input logic [                      3:0] gen_waiting1,
    input logic [                      1:0] ovr_valid,
    input logic [         2*`ARD_SEQ_W-1:0] ovr_seq,
    input logic                             cnt_rd_req,
    input logic [          `ARD_RULE_W-1:0] cnt_rd_rule,
    input logic                             cnt_rd_ack,
    input logic                             cnt_clr_req,
    input logic [          `ARD_RULE_W-1:0] cnt_clr_rule,
    input logic                             cnt_clr_all,
    input logic                             cnt_clr_ack,
    input logic                             cnt_init_done,
    input logic [                      1:0] ring_read,
    input logic [                      1:0] ring_hit,
    input logic [      `ARD_RING_DEPTH-1:0] ring0_valid,
    input logic [      `ARD_RING_DEPTH-1:0] ring1_valid,
    input logic [                      1:0] upd_push,
    input logic [                      1:0] upd_ready,
    input logic [                      4:1] cnt_forward,
    input logic                             cnt_forward_valid,
    input logic [                      1:0] log_accept,
    input logic [                      1:0] log_port_drop,
    input logic [                      1:0] log_drop_count
);

  localparam int L = `ARD_L;
  localparam int DATA_W = `ARD_DATA_W;
  localparam int KEEP_W = `ARD_KEEP_W;
  localparam int SEQ_W = `ARD_SEQ_W;
  localparam int META_BEAT_W = 78;
  localparam int META_PORT = 32;
  localparam int LOG_STORE_RECORDS = 16;

  typedef struct packed {
    int unsigned       cycle;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              user;
  } beat_t;

  int unsigned cycle;

  // Count edges since reset
  always_ff @(posedge clk) begin
    if (!aresetn) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Cycles since reset, for the link meter's delayed settings
  int unsigned since_reset;
  `ARD_COUNT_SINCE_RESET(since_reset, clk, aresetn, 2)

  // Port signals by index
  logic [DATA_W-1:0] s_data [2];
  logic [KEEP_W-1:0] s_keep [2];
  logic [       1:0] s_last;
  logic [       1:0] s_user;
  logic [DATA_W-1:0] m_data [2];
  logic [KEEP_W-1:0] m_keep [2];
  logic [       1:0] m_last;
  logic [       1:0] m_user;

  assign s_data = '{s0_data, s1_data};
  assign s_keep = '{s0_keep, s1_keep};
  assign s_last = {s1_last, s0_last};
  assign s_user = {s1_user, s0_user};
  assign m_data = '{m0_data, m1_data};
  assign m_keep = '{m0_keep, m1_keep};
  assign m_last = {m1_last, m0_last};
  assign m_user = {m1_user, m0_user};

  // Verdict of each beat at the output, taken from the lookup stage
  localparam int LOOK_TO_EXIT = `ARD_VP_LEAD - 1;

  logic [`ARD_VD_W-1:0] look_verdict[2] [LOOK_TO_EXIT];
  logic [`ARD_VD_W-1:0] exit_verdict[2];

  always_ff @(posedge clk) begin
    look_verdict[0][0] <= look0_verdict;
    look_verdict[1][0] <= look1_verdict;
    for (int stage = 1; stage < LOOK_TO_EXIT; stage++) begin
      look_verdict[0][stage] <= look_verdict[0][stage-1];
      look_verdict[1][stage] <= look_verdict[1][stage-1];
    end
  end

  assign exit_verdict = '{look_verdict[0][LOOK_TO_EXIT-1], look_verdict[1][LOOK_TO_EXIT-1]};

  // Expected byte of a forwarded beat, rewritten only in the translated field
  // and the checksum
  function automatic logic [7:0] expected_byte(logic [`ARD_VD_W-1:0] verdict, int position,
                                               logic [7:0] original);
    int field_start;
    int csum_start;
    if (!verdict[`ARD_VD_FWD_LSB] || !verdict[`ARD_VD_XLATE_LSB]) begin
      return original;
    end
    field_start = int'(verdict[`ARD_VD_XOFF_LSB+:8]) + (verdict[`ARD_VD_XSEL_LSB] ? 8 : 4);
    csum_start  = int'(verdict[`ARD_VD_XOFF_LSB+:8]) + 16;
    if (position >= field_start && position < field_start + 4) begin
      return verdict[`ARD_VD_XVAL_LSB+8*(3-(position-field_start))+:8];
    end
    if (position >= csum_start && position < csum_start + 2) begin
      return verdict[`ARD_VD_XCSUM_LSB+8*(1-(position-csum_start))+:8];
    end
    return original;
  endfunction

  // Every delay-line beat leaves L cycles after it entered, or its whole
  // packet is held back. Any other output beat is a generated one, which
  // starts outside every delay-line frame and goes out whole.
  for (genvar port = 0; port < 2; port++) begin : g_line
    beat_t line[$];
    logic exit_in_packet;
    logic packet_forwarded;
    int packet_beat;
    logic gen_open;

    always @(posedge clk) begin
      beat_t head;
      if (!aresetn) begin
        line.delete();
        exit_in_packet <= 1'b0;
        packet_beat    <= 0;
        gen_open       <= 1'b0;
      end else begin
        if (line.size() != 0 && line[0].cycle + L == cycle) begin
          head = line.pop_front();
          if (!exit_in_packet) begin
            packet_forwarded <= m_valid[port];
          end else begin
            assert (m_valid[port] == packet_forwarded)
            else $error("ard_verdict: port %0d packet split between forward and drop", port);
          end
          assert (!m_gen[port] && !gen_open)
          else $error("ard_verdict: port %0d generated beat meets a delay-line beat", port);
          if (m_valid[port]) begin
            assert (m_keep[port] == head.keep && m_last[port] == head.last &&
                    m_user[port] == head.user)
            else
              $error(
                  "ard_verdict: port %0d beat of cycle %0d changed on its way", port, head.cycle
              );
            for (int lane = 0; lane < KEEP_W; lane++) begin
              automatic int position = (exit_in_packet ? packet_beat : 0) * KEEP_W + lane;
              assert (m_data[port][lane*8+:8] == expected_byte(
                  exit_verdict[port], position, head.data[lane*8+:8]
              ))
              else
                $error(
                    "ard_verdict: port %0d byte %0d of the beat of cycle %0d rewritten wrongly",
                    port,
                    position,
                    head.cycle
                );
            end
          end
          packet_beat <= exit_in_packet ? packet_beat + 1 : 1;
          exit_in_packet <= !head.last;
        end else if (m_valid[port]) begin
          assert (m_gen[port])
          else
            $error(
                "ard_verdict: port %0d beat leaves with no beat entered %0d cycles before", port, L
            );
          assert (gen_open || !exit_in_packet)
          else $error("ard_verdict: port %0d generated frame starts inside a frame", port);
          assert (m_user[port] == 1'b0)
          else $error("ard_verdict: port %0d generated beat with tuser", port);
          gen_open <= !m_last[port];
        end else begin
          assert (!gen_open)
          else $error("ard_verdict: port %0d generated frame broken off", port);
        end
        if (s_valid[port]) begin
          line.push_back('{cycle, s_data[port], s_keep[port], s_last[port], s_user[port]});
        end
      end
    end

    // Link meter in 1/256 bytes, kept drained by one cycle. A write to
    // LINK_RATE reaches it one cycle late and a write to LINK_SLACK reaches
    // the start test two cycles late, as the specification allows.
    longint unsigned        drained;
    longint unsigned        drained_before;
    int                     sent;
    int                     sent_before;
    logic            [15:0] rate_seen;
    logic            [15:0] slack_seen     [2];

    always_comb begin
      sent = 0;
      if (m_valid[port]) begin
        sent = $countones(m_keep[port]) + (m_last[port] ? `ARD_WIRE_OVERHEAD : 0);
      end
    end

    always_ff @(posedge clk) begin
      if (!aresetn) begin
        drained        <= 0;
        drained_before <= 0;
        sent_before    <= 0;
      end else begin
        // Keep the meter empty in the first cycle out of reset, because its rate
        // copy still holds the setting from before the reset
        drained <= since_reset >= 1 && drained + 256 * longint'(sent) > longint'(rate_seen) ?
            drained + 256 * longint'(sent) - longint'(rate_seen) : 0;
        drained_before <= drained;
        sent_before <= sent;
      end
      rate_seen     <= link_rate[port*16+:16];
      slack_seen[0] <= link_slack[port*16+:16];
      slack_seen[1] <= slack_seen[0];
    end

    a_meter_room :
    assert property (@(posedge clk) disable iff (!$sampled(
        aresetn
    )) since_reset >= 2 && m_gen[port] && !gen_open |->
        ((drained_before + 256 * longint'(sent_before)) >> 8) < longint'(slack_seen[1]))
    else $error("ard_verdict: port %0d generated frame starts with the link meter full", port);
  end

  // Log records: a metadata beat, then one or two data beats
  logic log_in_record;
  int   log_beats;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      log_in_record <= 1'b0;
      log_beats     <= 0;
    end else if (log_valid && log_ready) begin
      log_in_record <= !log_last;
      log_beats     <= log_last ? 0 : log_beats + 1;
    end
  end

  // Count each port's records from acceptance until their last beat is taken
  logic       log_port;
  logic [1:0] log_leave;
  int         log_held  [2];

  assign log_leave = {2{log_valid && log_ready && log_last}} & {log_port, !log_port};

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      log_port <= 1'b0;
      log_held <= '{0, 0};
    end else begin
      if (log_valid && log_ready && !log_in_record) begin
        log_port <= log_data[META_PORT];
      end
      for (int port = 0; port < 2; port++) begin
        log_held[port] <= log_held[port] + int'(log_accept[port]) - int'(log_leave[port]);
      end
    end
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !aresetn |-> m_valid == 2'b00 && !log_valid)
  else $error("ard_verdict: output valid in reset");

  a_reset_acks :
  assert property (@(posedge clk) !aresetn |=> !cnt_rd_ack && !cnt_clr_ack && !cnt_init_done)
  else $error("ard_verdict: counter handshake right after a reset cycle");

  // Verdict ring
  a_ring_written :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) ring_read[0] |-> ring_hit[0])
  else $error("ard_verdict: port 0 first beat left before its verdict arrived");

  a_ring_written1 :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) ring_read[1] |-> ring_hit[1])
  else $error("ard_verdict: port 1 first beat left before its verdict arrived");

  a_ring_free0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) vd_valid && !vd_port |-> !ring0_valid[vd_seq])
  else $error("ard_verdict: port 0 verdict %0d overwrites a waiting one", vd_seq);

  a_ring_free1 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) vd_valid && vd_port |-> !ring1_valid[vd_seq])
  else $error("ard_verdict: port 1 verdict %0d overwrites a waiting one", vd_seq);

  a_overrun_free0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) ovr_valid[0] |-> !ring0_valid[ovr_seq[0+:SEQ_W]])
  else $error("ard_verdict: port 0 overrun overwrites a waiting verdict");

  a_overrun_free1 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) ovr_valid[1] |-> !ring1_valid[ovr_seq[SEQ_W+:SEQ_W]])
  else $error("ard_verdict: port 1 overrun overwrites a waiting verdict");

  a_overrun_vs_verdict :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) vd_valid && ovr_valid[vd_port] |-> ovr_seq[vd_port*SEQ_W+:SEQ_W] != vd_seq)
  else $error("ard_verdict: verdict and overrun for one packet");

  // Counter updates and host requests
  a_update_room0 :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) upd_push[0] |-> upd_ready[0])
  else $error("ard_verdict: port 0 counter update lost on a full queue");

  a_update_room1 :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) upd_push[1] |-> upd_ready[1])
  else $error("ard_verdict: port 1 counter update lost on a full queue");

  a_rd_ack_req :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) cnt_rd_ack |-> cnt_rd_req)
  else $error("ard_verdict: counter read acknowledged without a request");

  a_rd_ack_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) cnt_rd_ack |=> !cnt_rd_ack)
  else $error("ard_verdict: counter read acknowledged twice");

  a_rd_req_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) cnt_rd_req && !cnt_rd_ack |=> cnt_rd_req && $stable(
      cnt_rd_rule
  ))
  else $error("ard_verdict: counter read request changed before its acknowledge");

  a_clr_ack_req :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) cnt_clr_ack |-> cnt_clr_req)
  else $error("ard_verdict: counter clear acknowledged without a request");

  a_clr_ack_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) cnt_clr_ack |=> !cnt_clr_ack)
  else $error("ard_verdict: counter clear acknowledged twice");

  a_clr_req_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) cnt_clr_req && !cnt_clr_ack |=> cnt_clr_req && $stable(
      cnt_clr_rule
  ) && $stable(
      cnt_clr_all
  ))
  else $error("ard_verdict: counter clear request changed before its acknowledge");

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) cnt_init_done |=> cnt_init_done)
  else $error("ard_verdict: counter init done dropped");

  // Log stream
  a_log_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) log_valid && !log_ready |=> log_valid && $stable(
      log_data
  ) && $stable(
      log_keep
  ) && $stable(
      log_last
  ))
  else $error("ard_verdict: log beat changed before it was taken");

  a_log_meta :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) log_valid && !log_in_record |-> !log_last && log_keep == '1 &&
      log_data[DATA_W-1:META_BEAT_W] == '0 && !log_data[50])
  else $error("ard_verdict: log record does not start with a metadata beat");

  a_log_length :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) log_valid && log_last |-> log_beats inside {1, 2})
  else $error("ard_verdict: log record of %0d beats", log_beats + 1);

  a_log_store0 :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) log_held[0] <= LOG_STORE_RECORDS)
  else $error("ard_verdict: port 0 holds %0d log records", $sampled(log_held[0]));

  a_log_store1 :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) log_held[1] <= LOG_STORE_RECORDS)
  else $error("ard_verdict: port 1 holds %0d log records", $sampled(log_held[1]));

  // Every discarded record is counted in the next cycle, both ports together
  a_log_drop_count :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) 1'b1 |=> log_drop_count == 2'($past(
      log_port_drop[0]
  )) + 2'($past(
      log_port_drop[1]
  )))
  else $error("ard_verdict: log discards of the last cycle not counted");

  // Descriptors and marks
  a_mark_drops :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) vd_valid && vd_data[`ARD_VD_MARK_LSB] |-> !vd_data[`ARD_VD_FWD_LSB])
  else $error("ard_verdict: marked verdict %0d forwards", vd_seq);

  a_desc_with_mark :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) desc_valid == (vd_valid && vd_data[`ARD_VD_MARK_LSB]) && (!desc_valid || desc_port == vd_port))
  else $error("ard_verdict: descriptor without its marked verdict");

  a_desc_room :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) desc_valid |-> desc_ready[desc_port])
  else $error("ard_verdict: port %0d descriptor FIFO overflows", desc_port);

  // A descriptor needs two cycles to reach the FIFO head, so a marked
  // verdict written later than two cycles before its read loses its pop
  a_desc_at_mark0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) mark_read[0] |-> desc_head_valid[0])
  else $error("ard_verdict: port 0 marked packet read before its descriptor was ready");

  a_desc_at_mark1 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) mark_read[1] |-> desc_head_valid[1])
  else $error("ard_verdict: port 1 marked packet read before its descriptor was ready");

  // The pop reads a mark fetched a cycle early, which must be the ring's
  a_desc_pop :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) desc_pop == mark_read)
  else $error("ard_verdict: descriptor pops %b for marked reads %b", desc_pop, mark_read);

  a_desc_in_flight0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) int'(desc_count0) == $countones(
      ring0_valid & ring0_mark
  ))
  else
    $error(
        "ard_verdict: port 0 holds %0d descriptors for %0d marked verdicts",
        desc_count0,
        $countones(
            ring0_valid & ring0_mark
        )
    );

  a_desc_in_flight1 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) int'(desc_count1) == $countones(
      ring1_valid & ring1_mark
  ))
  else
    $error(
        "ard_verdict: port 1 holds %0d descriptors for %0d marked verdicts",
        desc_count1,
        $countones(
            ring1_valid & ring1_mark
        )
    );

  // Generated-frame queues
  a_frame_pop0 :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) frame_pop[0] |-> frame_valid[0])
  else $error("ard_verdict: output 0 takes a frame that is not there");

  a_frame_pop1 :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) frame_pop[1] |-> frame_valid[1])
  else $error("ard_verdict: output 1 takes a frame that is not there");

  a_queue_bound0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) gen_waiting0 <= gen_frames0 && int'(gen_frames0) <= `ARD_GEN_FIFO_DEPTH)
  else
    $error(
        "ard_verdict: output 0 queue holds %0d requests of %0d frames", gen_waiting0, gen_frames0
    );

  a_queue_bound1 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) gen_waiting1 <= gen_frames1 && int'(gen_frames1) <= `ARD_GEN_FIFO_DEPTH)
  else
    $error(
        "ard_verdict: output 1 queue holds %0d requests of %0d frames", gen_waiting1, gen_frames1
    );

  // Coverage
  c_drop_packet :
  cover property (@(posedge clk) disable iff (!$sampled(aresetn)) ring_read[0] ##1 !m_valid[0]);

  c_forward_ahead1 :
  cover property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) cnt_forward_valid && cnt_forward[1]);

  c_forward_ahead2 :
  cover property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) cnt_forward_valid && cnt_forward[2] && !cnt_forward[1]);

  c_forward_ahead3 :
  cover property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) cnt_forward_valid && cnt_forward[3] && cnt_forward[2:1] == 2'b00);

  c_forward_ahead4 :
  cover property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) cnt_forward_valid && cnt_forward[4] && cnt_forward[3:1] == 3'b000);

  c_log_short :
  cover property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) log_valid && log_ready && log_last && log_beats == 1);

  c_log_stall :
  cover property (@(posedge clk) disable iff (!$sampled(aresetn)) log_valid && !log_ready);

  c_clear_all :
  cover property (@(posedge clk) disable iff (!$sampled(aresetn)) cnt_clr_ack && cnt_clr_all);

  c_log_store_full :
  cover property (@(posedge clk) disable iff (!$sampled(aresetn)) log_held[0] == LOG_STORE_RECORDS);

  c_generated_two_beats :
  cover property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) m_gen[0] && !m_last[0] ##1 m_gen[0]);

  c_generated_after_packet :
  cover property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) m_valid[1] && !m_gen[1] && m_last[1] ##1 m_gen[1]);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) int'(gen_frames0) == `ARD_GEN_FIFO_DEPTH);

  c_log_drop_both :
  cover property (@(posedge clk) disable iff (!$sampled(aresetn)) log_drop_count == 2'd2);

endmodule
