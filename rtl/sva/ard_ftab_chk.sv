// Flow table checker

`include "ard_defs.vh"
`include "sva/ard_since_reset.svh"

// The checker reads single fields of wide words, so unused bits are expected
// verilator lint_off UNUSEDSIGNAL

module ard_ftab_chk #(
    parameter int BUCKETS = `ARD_FT_BUCKETS,
    parameter int WAYS = `ARD_FT_WAYS,
    parameter int TABLES = 4,
    parameter int IDX_W = BUCKETS > 1 ? $clog2(BUCKETS) : 1
) (
    input logic aclk,
    input logic aresetn,

    // RAM write ports and the init sweep
    input logic                        init_busy,
    input logic [                 3:0] ram_wr_en,
    input logic [         4*IDX_W-1:0] ram_wr_addr,
    input logic [4*WAYS*`ARD_FE_W-1:0] ram_wr_data,

    // Operations in and results out
    input logic                  hop_valid,
    input logic [`ARD_OPB_W-1:0] hop_data,
    input logic                  vd_valid,
    input logic [ `ARD_VD_W-1:0] vd_data,
    input logic                  vd_port,
    input logic                  desc_valid,
    input logic                  desc_port,
    input logic                  hres_valid,

    // Policy state of both epochs
    input logic [             1:0] policy_valid,
    input logic [2*`ARD_GEN_W-1:0] policy_gen,

    // Update stage
    input logic                        u_valid,
    input logic                        u_access,
    input logic                        u_key_op,
    input logic                        u_policy_ok,
    input logic [      `ARD_GEN_W-1:0] u_gen,
    input logic [                31:0] u_now,
    input logic [     `ARD_RULE_W-1:0] u_frule,
    input logic                        u_fmark,
    input logic [    `ARD_CANON_W-1:0] u_canon,
    input logic [ 4*`ARD_FT_BKT_W-1:0] u_index,
    input logic [4*WAYS*`ARD_FE_W-1:0] u_view,
    input logic [          4*WAYS-1:0] u_key_equal,
    input logic [          4*WAYS-1:0] u_live,

    // Packet of the update stage and the checks the loop selected
    input logic        u_tcp,
    input logic        u_side,
    input logic        u_syn,
    input logic        u_ack,
    input logic        u_rst,
    input logic [31:0] u_seq,
    input logic [31:0] u_ack_no,
    input logic [31:0] u_end,
    input logic [15:0] u_win,
    input logic        u_update,
    input logic        u_xlate,
    input logic        u_fwd,
    input logic        u_fill,
    input logic [ 9:0] u_checks,
    input logic [31:0] u_wins,
    input logic [31:0] u_wins_min1,
    input logic [31:0] u_end_limit,
    input logic [31:0] u_ack_limit,

    // Write-back stage
    input logic [                 3:0] wb_wen,
    input logic [ 4*`ARD_FT_BKT_W-1:0] wb_index,
    input logic [4*WAYS*`ARD_FE_W-1:0] wb_image,
    input logic [          4*WAYS-1:0] wb_way,
    input logic                        wb_scan,
    input logic [       `ARD_FE_W-1:0] wb_entry,
    input logic [  `ARD_FT_BEHIND-1:0] wb_flushed,

    // Flush stamps and valid bits of stages f2 to f4, f2 in the low bits
    input logic [(`ARD_FT_BEHIND-1)*`ARD_RULE_W-1:0] stage_frule,
    input logic [                `ARD_FT_BEHIND-2:0] stage_fmark,
    input logic [                `ARD_FT_BEHIND-2:0] stage_valid,

    // REMOVE statistic
    input logic [`ARD_STAT_INC_W-1:0] remove_inc
);

  localparam int FE_W = `ARD_FE_W;
  localparam int BK_W = WAYS * FE_W;
  localparam int SLOTS = 4 * WAYS;
  localparam int BKT_W = `ARD_FT_BKT_W;
  localparam int LAT = `ARD_FLOW_LAT;
  localparam int UPD_STAGE = 5;

  function automatic bit entry_live(input logic [FE_W-1:0] entry, input logic [31:0] now,
                                    input logic [`ARD_RULE_W-1:0] frule, input logic fmark);
    logic [31:0] age;
    bit flushed;
    age = now - entry[`ARD_FE_SEEN_LSB+:32];
    flushed = entry[`ARD_FE_RULE_LSB+:`ARD_RULE_W] == frule && entry[`ARD_FE_FMARK_LSB] != fmark;
    return entry[`ARD_FE_VALID_LSB] && !flushed && age <= entry[`ARD_FE_TMO_LSB+:32];
  endfunction

  // Shadow of every bucket, written with the RAMs
  logic [BK_W-1:0] shadow[4][BUCKETS];

  always_ff @(posedge aclk) begin
    for (int t = 0; t < 4; t++) begin
      if (ram_wr_en[t]) begin
        shadow[t][ram_wr_addr[t*IDX_W+:IDX_W]] <= ram_wr_data[t*BK_W+:BK_W];
      end
    end
  end

  // Count the valid entries that this cycle's writes clear
  logic [7:0] cleared_now;

  always_comb begin
    cleared_now = '0;
    if (aresetn && !init_busy) begin
      for (int t = 0; t < 4; t++) begin
        if (ram_wr_en[t]) begin
          for (int w = 0; w < WAYS; w++) begin
            cleared_now += 8'(shadow[t][ram_wr_addr[t*IDX_W+:IDX_W]][w*FE_W+`ARD_FE_VALID_LSB] &&
                              !ram_wr_data[(t*WAYS+w)*FE_W+`ARD_FE_VALID_LSB]);
          end
        end
      end
    end
  end

  // REMOVE counts every cleared entry when the write's operation leaves
  localparam int REMOVE_LAG = LAT - UPD_STAGE - 1;

  int unsigned since_reset;
  `ARD_COUNT_SINCE_RESET(since_reset, aclk, aresetn, REMOVE_LAG)

  // Reset is a term of each property in this checker, where it is sampled, because the
  // formal front end that reads the checker refuses $sampled in a disable iff
  a_remove_count :
  assert property (@(posedge aclk) !aresetn || since_reset < REMOVE_LAG || 8'(remove_inc) == $past(
      cleared_now, REMOVE_LAG
  ))
  else
    $error(
        "ard_ftab: REMOVE %0d, but %0d entries were cleared",
        remove_inc,
        $past(
            cleared_now, REMOVE_LAG
        )
    );

  // The buckets the update stage should see: the shadow plus the write one ahead
  logic [4*BK_W-1:0] expected_view;
  logic [ SLOTS-1:0] expected_live;
  logic [ SLOTS-1:0] expected_key_equal;
  bit                view_ok;
  bit                flags_ok;

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      logic [IDX_W-1:0] bucket;
      bucket = u_index[t*BKT_W+:IDX_W];
      if (t >= TABLES) begin
        expected_view[t*BK_W+:BK_W] = '0;
      end else if (wb_wen[t] && wb_index[t*BKT_W+:IDX_W] == bucket) begin
        expected_view[t*BK_W+:BK_W] = wb_image[t*BK_W+:BK_W];
      end else begin
        expected_view[t*BK_W+:BK_W] = shadow[t][bucket];
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      logic [FE_W-1:0] entry;
      entry = expected_view[s*FE_W+:FE_W];
      expected_live[s] = entry_live(entry, u_now, u_frule, u_fmark);
      expected_key_equal[s] = entry[`ARD_FE_KEY_LSB+:`ARD_CANON_W] == u_canon;
    end
    view_ok  = u_view == expected_view;

    // Key flags of a scan or flush are never read, and its key is undefined
    flags_ok = u_live == expected_live && (!u_key_op || u_key_equal == expected_key_equal);
  end

  // Allow one, two or four tables
  initial begin
    a_tables_supported :
    assert (TABLES == 1 || TABLES == 2 || TABLES == 4)
    else $error("ard_ftab: %0d tables are not supported", TABLES);
  end

  // Every operation sees every older write
  a_view_current :
  assert property (@(posedge aclk) !aresetn || !(u_valid && u_access) || view_ok)
  else $error("ard_ftab: update stage bucket differs from the table and the write ahead");

  a_flags_current :
  assert property (@(posedge aclk) !aresetn || !(u_valid && u_access) || flags_ok)
  else $error("ard_ftab: update stage way flags differ from the buckets it sees");

  // Policy state of each operation's own epoch, taken as it enters
  logic [           UPD_STAGE-1:0] policy_pipe_valid;
  logic [           UPD_STAGE-1:0] policy_pipe_ok;
  logic [UPD_STAGE*`ARD_GEN_W-1:0] policy_pipe_gen;
  logic                            entry_epoch;
  logic                            epoch_ok;

  assign entry_epoch = `ARD_OPB_EPOCH(hop_data);

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      policy_pipe_valid <= '0;
    end else begin
      policy_pipe_valid <= {policy_pipe_valid[UPD_STAGE-2:0], hop_valid};
    end
    policy_pipe_ok <= {policy_pipe_ok[UPD_STAGE-2:0], policy_valid[entry_epoch]};
    policy_pipe_gen <= {
      policy_pipe_gen[0+:(UPD_STAGE-1)*`ARD_GEN_W], policy_gen[entry_epoch*`ARD_GEN_W+:`ARD_GEN_W]
    };
  end

  assign epoch_ok = u_policy_ok == policy_pipe_ok[UPD_STAGE-1] &&
      u_gen == policy_pipe_gen[(UPD_STAGE-1)*`ARD_GEN_W+:`ARD_GEN_W];

  // Every operation decides under the policy of its own stamped epoch
  a_own_epoch :
  assert property (@(posedge aclk) !aresetn || !(u_valid && policy_pipe_valid[UPD_STAGE-1]) ||
                   epoch_ok)
  else
    $error(
        "ard_ftab: update stage policy valid %b generation %0d, not those of its epoch",
        u_policy_ok,
        u_gen
    );

  // Window checks from the entry as it really is, where the state machine uses them
  logic [FE_W-1:0] true_entry;
  logic [`ARD_WR_W-1:0] rec_s;
  logic [`ARD_WR_W-1:0] rec_r;
  logic [9:0] true_checks;
  logic [9:0] used_checks;
  logic [31:0] true_wins;
  logic [31:0] true_wins_min1;
  logic [31:0] true_ack;
  bit true_hit;
  bit own_ok;

  always_comb begin
    logic [`ARD_ST_W-1:0] state;
    logic [31:0] mw;
    logic [31:0] diff_1;
    logic [31:0] diff_2;
    logic [31:0] diff_3;
    logic [31:0] diff_4;
    logic [31:0] diff_end;
    logic [31:0] diff_limit;
    logic [31:0] diff_fin;
    bit unknown_s;
    bit unknown_r;
    bit window_states;
    bit open_states;
    bit proxy_wait;
    bit from_client;
    true_hit   = 1'b0;
    true_entry = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (expected_live[s] && expected_key_equal[s]) begin
        true_hit   = 1'b1;
        true_entry = expected_view[s*FE_W+:FE_W];
      end
    end
    rec_s = u_side ? true_entry[`ARD_FE_WR1_LSB+:`ARD_WR_W] : true_entry[`ARD_FE_WR0_LSB+:`ARD_WR_W];
    rec_r = u_side ? true_entry[`ARD_FE_WR0_LSB+:`ARD_WR_W] : true_entry[`ARD_FE_WR1_LSB+:`ARD_WR_W];
    state = true_entry[`ARD_FE_STATE_LSB+:`ARD_ST_W];
    unknown_s = rec_s[`ARD_WR_UNKNOWN_LSB];
    unknown_r = rec_r[`ARD_WR_UNKNOWN_LSB];
    window_states = state == `ARD_ST_SYN_RECV || state == `ARD_ST_ESTABLISHED ||
        state == `ARD_ST_CLOSING || state == `ARD_ST_CLOSED;
    open_states = state == `ARD_ST_SYN_SENT || state == `ARD_ST_SYN_RECV;
    proxy_wait = state == `ARD_ST_PROXY_SYN_SENT;
    from_client = true_entry[`ARD_FE_ORIG_LSB] == u_side;
    true_wins = u_syn ? {16'd0, u_win} : {16'd0, u_win} << rec_s[`ARD_WR_SCALE_LSB+:4];
    true_wins_min1 = true_wins == 32'd0 ? 32'd1 : true_wins;
    mw = rec_s[`ARD_WR_MAXWIN_LSB+:32] != 32'd0 ? rec_s[`ARD_WR_MAXWIN_LSB+:32] : 32'd66000;

    // A client's acknowledgment of a proxied entry counts in the server's numbers
    true_ack = u_ack_no;
    if (true_entry[`ARD_FE_PXY_LSB] && true_entry[`ARD_FE_ORIG_LSB] == u_side && u_ack &&
        state != `ARD_ST_PROXY_SYN_SENT) begin
      true_ack = u_ack_no + true_entry[`ARD_FE_DELTA_LSB+:32];
    end

    // Same order as the loop: checks 1 to 4, window, end, limit, FIN ack, ack equalities
    diff_1 = u_seq - rec_s[`ARD_WR_MAXEND_LSB+:32];
    diff_2 = u_end - (rec_s[`ARD_WR_END_LSB+:32] - rec_r[`ARD_WR_MAXWIN_LSB+:32]);
    diff_3 = true_ack - rec_r[`ARD_WR_END_LSB+:32];
    diff_4 = true_ack - (rec_r[`ARD_WR_END_LSB+:32] - mw);
    diff_end = u_end - rec_s[`ARD_WR_END_LSB+:32];
    diff_limit = true_ack + true_wins - rec_r[`ARD_WR_MAXEND_LSB+:32];
    diff_fin = true_ack - rec_r[`ARD_WR_FINEND_LSB+:32];
    true_checks[0] = diff_1[31] || diff_1 == 32'd0;
    true_checks[1] = !diff_2[31];
    true_checks[2] = diff_3[31] || diff_3 == 32'd0;
    true_checks[3] = !diff_4[31];
    true_checks[4] = true_wins > rec_s[`ARD_WR_MAXWIN_LSB+:32];
    true_checks[5] = !diff_end[31] && diff_end != 32'd0;
    true_checks[6] = !diff_limit[31] && diff_limit != 32'd0;
    true_checks[7] = !diff_fin[31];
    true_checks[8] = u_ack_no == rec_s[`ARD_WR_END_LSB+:32];
    true_checks[9] = true_ack == rec_r[`ARD_WR_END_LSB+:32];

    used_checks[0] = window_states && !unknown_s;
    used_checks[1] = window_states && !unknown_s && !unknown_r;
    used_checks[2] = window_states && !unknown_r && u_ack && !u_rst;
    used_checks[3] = window_states && !unknown_s && !unknown_r && u_ack && !u_rst;
    // A retransmitted cookie ACK refreshes its entry without the window checks
    used_checks[4] = u_update && !u_fill && !proxy_wait;
    used_checks[5] = u_update && !u_fill && !proxy_wait;
    used_checks[6] = u_update && u_ack && !(proxy_wait && from_client);
    used_checks[7] = u_update && u_ack && rec_r[`ARD_WR_FIN_LSB] && state != `ARD_ST_CLOSED;
    used_checks[8] = open_states && u_ack && !unknown_s;
    used_checks[9] = open_states && u_ack && !unknown_r;

    own_ok = !u_update || (u_wins == true_wins && u_wins_min1 == true_wins_min1 &&
        u_end_limit == u_end + true_wins_min1 && u_ack_limit == true_ack + true_wins);
  end

  a_checks_current :
  assert property (@(posedge aclk) !aresetn || !(u_valid && u_access && u_tcp && true_hit) ||
                   ((u_checks ^ true_checks) & used_checks) == '0)
  else
    $error(
        "ard_ftab: window checks %b, from the entry %b, used %b", u_checks, true_checks, used_checks
    );

  a_own_values :
  assert property (@(posedge aclk) !aresetn || !(u_valid && u_access && u_tcp) || own_ok)
  else $error("ard_ftab: window values of the packet taken with the wrong scale");

  // Translation only on a forwarded packet of a proxied entry
  a_xlate_proxied :
  assert property (@(posedge aclk) !aresetn || !(u_valid && u_xlate) ||
                   (u_fwd && u_tcp && true_hit && true_entry[`ARD_FE_PXY_LSB]))
  else $error("ard_ftab: translation of a packet that is dropped or of no proxied entry");

  a_xlate_forwarded :
  assert property (@(posedge aclk) !aresetn || !(vd_valid && vd_data[`ARD_VD_XLATE_LSB]) ||
                   vd_data[`ARD_VD_FWD_LSB])
  else $error("ard_ftab: verdict translates a dropped packet");

  // A marked packet is dropped, and has its descriptor in the same cycle
  a_mark_drops :
  assert property (@(posedge aclk) !aresetn || !(vd_valid && vd_data[`ARD_VD_MARK_LSB]) ||
                   !vd_data[`ARD_VD_FWD_LSB])
  else $error("ard_ftab: marked packet forwarded");

  a_desc_with_mark :
  assert property (@(posedge aclk) !aresetn ||
                   (desc_valid == (vd_valid && vd_data[`ARD_VD_MARK_LSB]) &&
                    (!desc_valid || desc_port == vd_port)))
  else $error("ard_ftab: descriptor %b without its marked verdict", desc_valid);

  // No key is held twice among the candidates of the key just written
  logic                    held_op_reg;
  logic [            31:0] held_now_reg;
  logic [ `ARD_RULE_W-1:0] held_frule_reg;
  logic                    held_fmark_reg;
  logic [`ARD_CANON_W-1:0] held_canon_reg;
  int                      held_count;

  always_ff @(posedge aclk) begin
    held_op_reg    <= aresetn && u_valid && u_access && u_key_op;
    held_now_reg   <= u_now;
    held_frule_reg <= u_frule;
    held_fmark_reg <= u_fmark;
    held_canon_reg <= u_canon;
  end

  always_comb begin
    held_count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [FE_W-1:0] entry;
      entry = wb_image[s*FE_W+:FE_W];
      if (entry_live(
              entry, held_now_reg, held_frule_reg, held_fmark_reg
          ) && entry[`ARD_FE_KEY_LSB+:`ARD_CANON_W] == held_canon_reg) begin
        held_count++;
      end
    end
  end

  a_key_unique :
  assert property (@(posedge aclk) !aresetn || !(held_op_reg && |wb_way) || held_count <= 1)
  else $error("ard_ftab: key held %0d times among its candidates", held_count);

  // One read and at most one write per table and cycle
  a_one_writer :
  assert property (@(posedge aclk) !aresetn || !(init_busy && |wb_wen))
  else $error("ard_ftab: an operation wrote during the init sweep");

  // Check that a scan writes no entry, since the merge lets it steer only the fields it
  // rewrites
  a_scan_no_entry :
  assert property (@(posedge aclk) !aresetn || !(wb_scan && |wb_way))
  else $error("ard_ftab: a scan step also wrote an entry");

  // Fixed latency of verdicts and host results
  logic [LAT-1:0] pkt_pipe;
  logic [LAT-1:0] host_pipe;
  logic [`ARD_OP_W-1:0] hop_kind;

  assign hop_kind = `ARD_OPB_KIND(hop_data);

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      pkt_pipe  <= '0;
      host_pipe <= '0;
    end else begin
      pkt_pipe <= {pkt_pipe[LAT-2:0], hop_valid && hop_kind == `ARD_OP_PKT};
      host_pipe <= {
        host_pipe[LAT-2:0],
        hop_valid && (hop_kind == `ARD_OP_INSERT || hop_kind == `ARD_OP_QUERY ||
                      hop_kind == `ARD_OP_DELETE)
      };
    end
  end

  a_verdict_latency :
  assert property (@(posedge aclk) !aresetn || vd_valid == pkt_pipe[LAT-1])
  else $error("ard_ftab: verdict not exactly %0d cycles after its operation", LAT);

  a_host_latency :
  assert property (@(posedge aclk) !aresetn || hres_valid == host_pipe[LAT-1])
  else $error("ard_ftab: host result not exactly %0d cycles after its operation", LAT);

  // Packet operations of one port enter at least three cycles apart, as the slot rotation
  // issues them. The update stage relies on it, because a P2, the server's SYN+ACK and a
  // client's packet of one flow in three adjacent cycles get a wrong translation.
  logic [1:0] port_pkt_now;
  logic [1:0] port_pkt_d1;
  logic [1:0] port_pkt_d2;

  assign port_pkt_now = {2{hop_valid && hop_kind == `ARD_OP_PKT}} & (
      `ARD_OPB_PORT(hop_data)
      ? 2'b10 : 2'b01);

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      port_pkt_d1 <= '0;
      port_pkt_d2 <= '0;
    end else begin
      port_pkt_d1 <= port_pkt_now;
      port_pkt_d2 <= port_pkt_d1;
    end
  end

  a_port_spacing :
  assert property (@(posedge aclk) !aresetn || (port_pkt_now & (port_pkt_d1 | port_pkt_d2)) == 2'b00)
  else
    $error(
        "ard_ftab: two packet operations of port %0d closer than three cycles",
        `ARD_OPB_PORT(hop_data)
    );

  // The flush tests that the update loop and stages f2 to f4 take from registers match the
  // entry written back against the stamps of the operation in each of them
  bit flushed_ok;

  always_comb begin
    flushed_ok = !u_valid || wb_flushed[`ARD_FT_BEHIND-1] == (
        wb_entry[`ARD_FE_RULE_LSB+:`ARD_RULE_W] == u_frule &&
        wb_entry[`ARD_FE_FMARK_LSB] != u_fmark);
    for (int stage = 0; stage < `ARD_FT_BEHIND - 1; stage++) begin
      if (stage_valid[stage] && wb_flushed[stage] != (
              wb_entry[`ARD_FE_RULE_LSB+:`ARD_RULE_W] ==
              stage_frule[stage*`ARD_RULE_W+:`ARD_RULE_W] &&
              wb_entry[`ARD_FE_FMARK_LSB] != stage_fmark[stage])) begin
        flushed_ok = 1'b0;
      end
    end
  end

  a_flushed_behind :
  assert property (@(posedge aclk) !aresetn || wb_wen == 4'd0 || flushed_ok)
  else $error("ard_ftab: registered flush test of the write-back entry is wrong");

  // The microsecond stamps of operations in flight differ by at most one
  logic [LAT-1:0] now_valid_pipe;
  logic [   31:0] now_pipe       [LAT];
  bit             now_ok;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      now_valid_pipe <= '0;
    end else begin
      now_valid_pipe <= {now_valid_pipe[LAT-2:0], hop_valid};
    end
    now_pipe[0] <= `ARD_OPB_NOW(hop_data);
    for (int stage = 1; stage < LAT; stage++) begin
      now_pipe[stage] <= now_pipe[stage-1];
    end
  end

  always_comb begin
    now_ok = 1'b1;
    for (int stage = 0; stage < LAT; stage++) begin
      if (now_valid_pipe[stage] && (`ARD_OPB_NOW(hop_data) - now_pipe[stage]) > 32'd1) begin
        now_ok = 1'b0;
      end
    end
  end

  a_now_steps :
  assert property (@(posedge aclk) !aresetn || !hop_valid || now_ok)
  else $error("ard_ftab: microsecond stamp moved by more than one within %0d cycles", LAT);

endmodule
