// Flow table update stage

`include "ard_defs.vh"

module ard_ftab_upd #(
    parameter WAYS   = `ARD_FT_WAYS,
    parameter TABLES = 4,
    parameter CNT_W  = 4
) (
    // Operation
    input wire op_pkt,
    input wire op_insert,
    input wire op_query,
    input wire op_delete,
    input wire op_scan,
    input wire op_access,

    // Packet before the lookup
    input wire                   exc_set,
    input wire                   exc_fwd_bit,
    input wire                   policy_ok,
    input wire                   nopolicy_fwd,
    input wire                   collision_fwd,
    input wire                   stateless,
    input wire                   match,
    input wire [ `ARD_ACT_W-1:0] action,
    input wire [`ARD_RULE_W-1:0] rule,
    input wire                   can_create,
    input wire                   bad_cmd,

    // Packet header
    input wire        is_tcp,
    input wire        is_udp,
    input wire        is_icmp,
    input wire        syn,
    input wire        ack,
    input wire        rst,
    input wire        fin,
    input wire        side,
    input wire [ 3:0] own_scale,
    input wire [31:0] seq_end,

    // Stamps and host arguments
    input wire [            31:0] now,
    input wire                    fmark,
    input wire [  `ARD_GEN_W-1:0] gen,
    input wire [   `ARD_ST_W-1:0] host_state_arg,
    input wire [            31:0] host_tmo_arg,
    input wire [ `ARD_RULE_W-1:0] host_rule_arg,
    input wire                    host_tmo_ge1,
    input wire [`ARD_CANON_W-1:0] canon,

    // Flush stamps of the operations one to four behind, those now in stages f4 to f1
    input wire [`ARD_FT_BEHIND*`ARD_RULE_W-1:0] behind_frule,
    input wire [            `ARD_FT_BEHIND-1:0] behind_fmark,

    // SYN proxy: the packet's cookie and its compares
    input wire        lone_syn_tcp,
    input wire        cookie_ack,
    input wire        cookie_ok,
    input wire        payload_zero,
    input wire [31:0] seq_no,
    input wire [31:0] cookie,
    input wire [ 3:0] cookie_ws,
    input wire [31:0] cookie_win,
    input wire [31:0] new_delta,
    input wire [31:0] new_delta_one,
    input wire [ 1:0] seq_c_end,
    input wire [ 1:0] cookie_delta,
    input wire        resend_due,
    input wire        resend_zero,
    input wire        resend_one,
    input wire [ 1:0] live_host,
    input wire [ 1:0] live_ahead_host,
    input wire        p2_ack_is_r_end,
    input wire        p2_maxend_grows,

    // Buckets and flags with every write up to two ahead
    input wire [4*WAYS*`ARD_FE_W-1:0] images,
    input wire [          4*WAYS-1:0] key_equal,
    input wire [          4*WAYS-1:0] live,
    input wire [          4*WAYS-1:0] cand,
    input wire [       `ARD_FE_W-1:0] cand_entry,
    input wire [      `ARD_GEN_W-1:0] cand_gen_scanned,
    input wire                        ahead_fmark,
    input wire [         4*CNT_W-1:0] count,
    input wire [         4*CNT_W-1:0] count_up,
    input wire [         4*CNT_W-1:0] count_down,

    // Precomputed checks and values
    input wire [1:0] check_1,
    input wire [3:0] check_2,
    input wire [1:0] check_3,
    input wire [3:0] check_4,
    input wire [3:0] win_grows,
    input wire [1:0] end_grows,
    input wire [3:0] maxend_grows,
    input wire [1:0] fin_acked,
    input wire [1:0] ack_is_s_end,
    input wire [1:0] ack_is_r_end,
    input wire [2*`ARD_NUM_TIMEOUTS-1:0] live_reg,
    input wire [1:0] live_tmo,
    input wire cand_tmo_ge1,
    input wire cand_tmo_ge2,
    input wire [2*32-1:0] wins,
    input wire [2*32-1:0] wins_min1,
    input wire [2*32-1:0] end_limit,
    input wire [2*32-1:0] ack_limit,

    // The acknowledgment checks translated by the stored delta and by a P8 one ahead
    input wire [1:0] check_3_xs,
    input wire [3:0] check_4_xs,
    input wire [1:0] fin_acked_xs,
    input wire [1:0] ack_is_r_end_xs,
    input wire [3:0] maxend_grows_xs,
    input wire [2*32-1:0] ack_limit_xs,
    input wire [1:0] check_3_x1,
    input wire [3:0] check_4_x1,
    input wire [1:0] fin_acked_x1,
    input wire [1:0] ack_is_r_end_x1,
    input wire [3:0] maxend_grows_x1,
    input wire [2*32-1:0] ack_limit_x1,

    // Relation to the operation one ahead
    input wire       key_same,
    input wire [3:0] same_index,
    input wire       late,

    // Timeout registers
    input wire [32*`ARD_NUM_TIMEOUTS-1:0] timeouts,
    input wire [   `ARD_NUM_TIMEOUTS-1:0] timeouts_ge1,
    input wire [   `ARD_NUM_TIMEOUTS-1:0] timeouts_ge2,

    // Write of the operation one ahead
    input wire [                 3:0] ahead_wen,
    input wire [4*WAYS*`ARD_FE_W-1:0] ahead_image,
    input wire [          4*WAYS-1:0] ahead_valid,
    input wire [          4*WAYS-1:0] ahead_way,
    input wire                        ahead_scan,
    input wire                        ahead_new_key,
    input wire [       `ARD_FE_W-1:0] ahead_entry,
    input wire                        ahead_updated,
    input wire                        ahead_created,
    input wire                        ahead_host,
    input wire [                 1:0] ahead_wr_end,
    input wire [                 1:0] ahead_wr_maxend,
    input wire [                 1:0] ahead_wr_maxwin,
    input wire [                 1:0] ahead_wr_scale,
    input wire [                 1:0] ahead_wr_finend,
    input wire [                 1:0] ahead_live_at,
    input wire                        ahead_flushed,
    input wire                        ahead_seen_fresh,
    input wire                        ahead_tmo_set,
    input wire [       `ARD_ST_W-1:0] ahead_tmo_state,
    input wire                        ahead_tmo_ge1,
    input wire                        ahead_tmo_ge2,
    input wire                        ahead_keep,
    input wire                        ahead_estab,
    input wire                        ahead_sent,

    // This operation's write
    output reg  [                 3:0] wr_wen,
    output wire [4*WAYS*`ARD_FE_W-1:0] wr_base,
    output reg  [          4*WAYS-1:0] wr_way,
    output wire [          4*WAYS-1:0] wr_scan_live,
    output wire                        wr_scan,
    output wire                        wr_new_key,
    output reg  [       `ARD_FE_W-1:0] wr_entry,
    output wire                        wr_updated,
    output wire                        wr_created,
    output wire                        wr_host,
    output reg  [                 1:0] wr_end,
    output reg  [                 1:0] wr_maxend,
    output reg  [                 1:0] wr_maxwin,
    output reg  [                 1:0] wr_scale,
    output reg  [                 1:0] wr_finend,
    output reg  [                 1:0] wr_live_at,
    output reg  [  `ARD_FT_BEHIND-1:0] wr_flushed,
    output wire                        wr_seen_fresh,
    output wire                        wr_tmo_set,
    output wire [       `ARD_ST_W-1:0] wr_tmo_state,
    output reg                         wr_tmo_ge1,
    output reg                         wr_tmo_ge2,
    output wire                        wr_keep,
    output wire                        wr_estab,
    output wire                        wr_sent,

    // Verdict and host result
    output wire                   vd_fwd,
    output wire [ `ARD_RSN_W-1:0] vd_reason,
    output wire [  `ARD_ST_W-1:0] vd_state,
    output wire [  `ARD_CS_W-1:0] host_status,
    output wire                   host_hit,
    output wire [  `ARD_ST_W-1:0] hit_state,
    output wire [           31:0] hit_seen,
    output wire [`ARD_RULE_W-1:0] hit_rule,
    output wire [           31:0] hit_tmo,
    output wire [     4*WAYS+4:0] stats,

    // Response descriptor and translation, with the client's record before the packet
    output wire [`ARD_DK_W-1:0] desc_kind,
    output wire                 desc_gap,
    output wire                 xlate,
    output wire                 from_client,
    output wire [         31:0] delta,
    output wire [         31:0] client_end,
    output wire [         31:0] client_maxwin,
    output wire [          3:0] client_scale,
    output wire [          1:0] client_mssc,
    output wire [          3:0] client_ws,
    output wire [          5:0] px_stats,

    // Way flags of the update stage, for the checker
    output wire [4*WAYS-1:0] view_key_equal,
    output wire [4*WAYS-1:0] view_live
);

  localparam FE_W = `ARD_FE_W;
  localparam BK_W = WAYS * FE_W;
  localparam SLOTS = 4 * WAYS;
  localparam NT = `ARD_NUM_TIMEOUTS;
  localparam WR_W = `ARD_WR_W;
  localparam [3:0] HOST_SCALE = 4'd14;

  integer table_index;
  integer slot;

  // Buckets with the write one ahead
  wire [3:0] same_bucket;
  reg [4*BK_W-1:0] view_image;

  assign same_bucket = ahead_wen & same_index;
  assign wr_base = view_image;

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      if (same_bucket[table_index]) begin
        view_image[table_index*BK_W+:BK_W] = ahead_image[table_index*BK_W+:BK_W];
      end else begin
        view_image[table_index*BK_W+:BK_W] = images[table_index*BK_W+:BK_W];
      end
    end
  end

  // Way flags with the write one ahead
  wire [SLOTS-1:0] key_equal_now;
  wire [SLOTS-1:0] live_now;
  wire [SLOTS-1:0] live_ahead_unused;
  wire [SLOTS-1:0] hit_way;
  wire             hit;

  ard_ftab_fix #(
      .WAYS(WAYS)
  ) u_fix (
      .key_equal_in  (key_equal),
      .live_in       (live),
      .live_ahead_in (live),
      .same_bucket   (same_bucket),
      .wr_way        (ahead_way),
      .wr_scan       (ahead_scan),
      .wr_new_key    (ahead_new_key),
      .wr_live_at    (ahead_live_at),
      .wr_flushed    (ahead_flushed),
      .wr_valid      (ahead_valid),
      .key_same      (key_same),
      .late          (late),
      .late_ahead    (late),
      .key_equal_out (key_equal_now),
      .live_out      (live_now),
      .live_ahead_out(live_ahead_unused)
  );

  assign hit_way = key_equal_now & live_now;
  assign hit = |hit_way;
  assign view_key_equal = key_equal_now;
  assign view_live = live_now;

  // Entry of this key as the write ahead left it
  reg  [     3:0] cand_tables;
  wire            ahead_wrote;
  wire            ahead_whole;
  wire            ahead_scanned;
  reg  [FE_W-1:0] entry;
  wire [WR_W-1:0] rec_s;
  wire [WR_W-1:0] rec_r;

  assign ahead_wrote   = key_same && (ahead_updated || ahead_created || ahead_host);
  assign ahead_whole   = key_same && (ahead_created || (ahead_host && !ahead_keep));
  assign ahead_scanned = ahead_scan && |(same_bucket & cand_tables);

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      cand_tables[table_index] = |cand[table_index*WAYS+:WAYS];
    end
  end

  always @* begin
    if (ahead_wrote) begin
      entry = ahead_entry;
    end else begin
      entry = cand_entry;
      if (ahead_scanned) begin
        entry[`ARD_FE_GEN_LSB+:`ARD_GEN_W] = cand_gen_scanned;
        entry[`ARD_FE_FMARK_LSB] = ahead_fmark;
      end
    end
  end

  assign hit_state = entry[`ARD_FE_STATE_LSB+:`ARD_ST_W];
  assign hit_seen = entry[`ARD_FE_SEEN_LSB+:32];
  assign hit_rule = entry[`ARD_FE_RULE_LSB+:`ARD_RULE_W];
  assign hit_tmo = entry[`ARD_FE_TMO_LSB+:32];
  assign rec_s = side ? entry[`ARD_FE_WR1_LSB+:WR_W] : entry[`ARD_FE_WR0_LSB+:WR_W];
  assign rec_r = side ? entry[`ARD_FE_WR0_LSB+:WR_W] : entry[`ARD_FE_WR1_LSB+:WR_W];

  // Fields that the write ahead set, seen from this side
  wire src_end_s;
  wire src_maxend_s;
  wire src_maxwin_s;
  wire src_scale_s;
  wire src_end_r;
  wire src_maxend_r;
  wire src_maxwin_r;
  wire src_finend_r;

  assign src_end_s = ahead_whole || (key_same && ahead_updated && ahead_wr_end[side]);
  assign src_maxend_s = ahead_whole || (key_same && ahead_updated && ahead_wr_maxend[side]);
  assign src_maxwin_s = ahead_whole || (key_same && ahead_updated && ahead_wr_maxwin[side]);
  assign src_scale_s = ahead_whole || (key_same && ahead_updated && ahead_wr_scale[side]);
  assign src_end_r = ahead_whole || (key_same && ahead_updated && ahead_wr_end[!side]);
  assign src_maxend_r = ahead_whole || (key_same && ahead_updated && ahead_wr_maxend[!side]);
  assign src_maxwin_r = ahead_whole || (key_same && ahead_updated && ahead_wr_maxwin[!side]);
  assign src_finend_r = ahead_whole || (key_same && ahead_updated && ahead_wr_finend[!side]);

  // Select the checks by source
  wire sel_check_1;
  wire sel_check_2;
  wire sel_check_3;
  wire sel_check_4;
  wire sel_win_grows;
  wire sel_end_grows;
  wire sel_maxend_grows;
  wire sel_fin_acked;
  wire sel_ack_is_s_end;
  wire sel_ack_is_r_end;

  // A client's acknowledgment of a proxied entry is taken with the delta added, the one a P8
  // one ahead writes or else the stored one
  wire translate;
  wire ahead_delta;

  assign translate = is_tcp && ack && entry[`ARD_FE_PXY_LSB] && entry[`ARD_FE_ORIG_LSB] == side &&
      entry[`ARD_FE_STATE_LSB+:`ARD_ST_W] != `ARD_ST_PROXY_SYN_SENT;
  assign ahead_delta = key_same && ahead_updated && ahead_estab;

  wire [1:0] use_check_3;
  wire [3:0] use_check_4;
  wire [1:0] use_fin_acked;
  wire [1:0] use_ack_is_r_end;
  wire [3:0] use_maxend_grows;

  assign use_check_3 = !translate ? check_3 : ahead_delta ? check_3_x1 : check_3_xs;
  assign use_check_4 = !translate ? check_4 : ahead_delta ? check_4_x1 : check_4_xs;
  assign use_fin_acked = !translate ? fin_acked : ahead_delta ? fin_acked_x1 : fin_acked_xs;
  assign use_ack_is_r_end = !translate ? ack_is_r_end :
      ahead_delta ? ack_is_r_end_x1 : ack_is_r_end_xs;
  assign use_maxend_grows = !translate ? maxend_grows :
      ahead_delta ? maxend_grows_x1 : maxend_grows_xs;

  // A P2 one ahead writes the client's record from the cookie ACK's SEQ and window. Only a
  // server's packet reads that record in PROXY_SYN_SENT, for END and MAXEND alone.
  wire ahead_p2;

  assign ahead_p2 = key_same && ahead_created && ahead_entry[`ARD_FE_PXY_LSB];

  // Delta of a P8, formed from the cookie of a P2 one ahead when there is one
  wire [31:0] estab_delta;

  assign estab_delta = ahead_p2 ? new_delta_one : new_delta;

  assign sel_check_1 = check_1[src_maxend_s];
  assign sel_check_2 = check_2[{src_end_s, src_maxwin_r}];
  assign sel_check_3 = use_check_3[src_end_r];
  assign sel_check_4 = use_check_4[{src_end_r, src_maxwin_s}];
  assign sel_win_grows = win_grows[{src_scale_s, src_maxwin_s}];
  assign sel_end_grows = end_grows[src_end_s];
  assign sel_maxend_grows = ahead_p2 ? p2_maxend_grows :
      use_maxend_grows[{src_scale_s, src_maxend_r}];
  assign sel_fin_acked = use_fin_acked[src_finend_r];
  assign sel_ack_is_s_end = ack_is_s_end[src_end_s];
  assign sel_ack_is_r_end = ahead_p2 ? p2_ack_is_r_end : use_ack_is_r_end[src_end_r];

  // Own window values for the scale in force
  wire [31:0] own_wins;
  wire [31:0] own_wins_min1;
  wire [31:0] own_end_limit;
  wire [31:0] own_ack_limit;

  assign own_wins = src_scale_s ? wins[32+:32] : wins[0+:32];
  assign own_wins_min1 = src_scale_s ? wins_min1[32+:32] : wins_min1[0+:32];
  assign own_end_limit = src_scale_s ? end_limit[32+:32] : end_limit[0+:32];
  wire [2*32-1:0] use_ack_limit;

  assign use_ack_limit = !translate ? ack_limit : ahead_delta ? ack_limit_x1 : ack_limit_xs;
  assign own_ack_limit = src_scale_s ? use_ack_limit[32+:32] : use_ack_limit[0+:32];

  // Placement
  wire [SLOTS-1:0] place_way;
  wire             full;

  ard_ftab_place #(
      .WAYS  (WAYS),
      .TABLES(TABLES),
      .CNT_W (CNT_W)
  ) u_place (
      .count      (count),
      .count_up   (count_up),
      .count_down (count_down),
      .same_bucket(same_bucket),
      .wr_way     (ahead_way),
      .live_before(live),
      .live_after (live_now),
      .place      (place_way),
      .full       (full)
  );

  // Verdict and next entry controls
  wire                 do_update;
  wire                 do_new;
  wire                 do_host;
  wire                 do_remove;
  wire                 do_place;
  wire                 fill_s;
  wire                 scale_s;
  wire                 end_s;
  wire                 maxwin_s;
  wire                 maxend_r;
  wire                 fin_s_set;
  wire                 finack_r_set;
  wire                 refresh;
  wire                 set_gen;
  wire                 state_change;
  wire [`ARD_ST_W-1:0] new_state;
  wire                 st_exception;
  wire                 st_collision;
  wire                 st_out_of_state;
  wire                 st_insert;
  wire                 st_remove;
  wire                 px_new;
  wire                 px_estab;
  wire                 px_sent;
  wire                 host_keep;
  wire                 st_cookie_sent;
  wire                 st_cookie_valid;
  wire                 st_cookie_bad;
  wire                 st_px_rst;
  wire                 st_px_estab;

  // Compares of a retransmitted cookie ACK, against the entry a P2 one ahead created or the
  // stored one, and its resend interval from the time of the last SYN
  wire                 ahead_made;
  wire                 p5_match;
  wire                 resend_now;

  assign ahead_made = key_same && ahead_created;
  assign p5_match = cookie_ack && payload_zero && seq_c_end[ahead_made] && cookie_delta[ahead_made];
  assign resend_now = (key_same && ahead_wrote && ahead_sent) ?
      (resend_zero || (late && resend_one)) : resend_due;

  ard_state u_state (
      .op_pkt         (op_pkt),
      .op_insert      (op_insert),
      .op_query       (op_query),
      .op_delete      (op_delete),
      .op_access      (op_access),
      .exc_set        (exc_set),
      .exc_fwd_bit    (exc_fwd_bit),
      .policy_ok      (policy_ok),
      .nopolicy_fwd   (nopolicy_fwd),
      .stateless      (stateless),
      .match          (match),
      .action         (action),
      .can_create     (can_create),
      .collision_fwd  (collision_fwd),
      .bad_cmd        (bad_cmd),
      .is_tcp         (is_tcp),
      .is_udp         (is_udp),
      .is_icmp        (is_icmp),
      .syn            (syn),
      .ack            (ack),
      .rst            (rst),
      .fin            (fin),
      .side           (side),
      .hit            (hit),
      .hit_state      (entry[`ARD_FE_STATE_LSB+:`ARD_ST_W]),
      .hit_orig       (entry[`ARD_FE_ORIG_LSB]),
      .hit_host       (entry[`ARD_FE_HOST_LSB]),
      .gen_stale      (entry[`ARD_FE_GEN_LSB+:`ARD_GEN_W] != gen),
      .unknown_s      (rec_s[`ARD_WR_UNKNOWN_LSB]),
      .unknown_r      (rec_r[`ARD_WR_UNKNOWN_LSB]),
      .fin_s          (rec_s[`ARD_WR_FIN_LSB]),
      .fin_r          (rec_r[`ARD_WR_FIN_LSB]),
      .finack_s       (rec_s[`ARD_WR_FINACK_LSB]),
      .finack_r       (rec_r[`ARD_WR_FINACK_LSB]),
      .check_1        (sel_check_1),
      .check_2        (sel_check_2),
      .check_3        (sel_check_3),
      .check_4        (sel_check_4),
      .win_grows      (sel_win_grows),
      .end_grows      (sel_end_grows),
      .maxend_grows   (sel_maxend_grows),
      .fin_acked      (sel_fin_acked),
      .ack_is_s_end   (sel_ack_is_s_end),
      .ack_is_r_end   (sel_ack_is_r_end),
      .full           (full),
      .lone_syn_tcp   (lone_syn_tcp),
      .cookie_ack     (cookie_ack),
      .cookie_ok      (cookie_ok),
      .hit_pxy        (entry[`ARD_FE_PXY_LSB]),
      .p5_match       (p5_match),
      .resend_due     (resend_now),
      .wr_update      (do_update),
      .wr_new         (do_new),
      .wr_host        (do_host),
      .wr_remove      (do_remove),
      .wr_place       (do_place),
      .fill_s         (fill_s),
      .scale_s        (scale_s),
      .end_s          (end_s),
      .maxwin_s       (maxwin_s),
      .maxend_r       (maxend_r),
      .fin_s_set      (fin_s_set),
      .finack_r_set   (finack_r_set),
      .refresh        (refresh),
      .set_gen        (set_gen),
      .state_change   (state_change),
      .new_state      (new_state),
      .px_new         (px_new),
      .px_estab       (px_estab),
      .px_sent        (px_sent),
      .host_keep      (host_keep),
      .xlate          (xlate),
      .vd_fwd         (vd_fwd),
      .vd_reason      (vd_reason),
      .vd_state       (vd_state),
      .host_status    (host_status),
      .host_hit       (host_hit),
      .desc_kind      (desc_kind),
      .desc_gap       (desc_gap),
      .st_exception   (st_exception),
      .st_collision   (st_collision),
      .st_out_of_state(st_out_of_state),
      .st_insert      (st_insert),
      .st_remove      (st_remove),
      .st_cookie_sent (st_cookie_sent),
      .st_cookie_valid(st_cookie_valid),
      .st_cookie_bad  (st_cookie_bad),
      .st_px_rst      (st_px_rst),
      .st_px_estab    (st_px_estab)
  );

  // Timeout register of the new state
  reg     [         31:0] state_tmo;
  reg                     state_tmo_ge1;
  reg                     state_tmo_ge2;
  reg     [          1:0] state_live;

  integer                 state_index;
  reg     [`ARD_ST_W-1:0] state_code;
  reg     [`ARD_ST_W-1:0] ahead_code;

  always @* begin
    state_tmo     = 32'd0;
    state_tmo_ge1 = 1'b0;
    state_tmo_ge2 = 1'b0;
    state_live    = 2'b00;
    for (state_index = 0; state_index < NT; state_index = state_index + 1) begin
      state_code = state_index[`ARD_ST_W-1:0] + 1'b1;
      if (new_state == state_code) begin
        state_tmo     = timeouts[32*state_index+:32];
        state_tmo_ge1 = timeouts_ge1[state_index];
        state_tmo_ge2 = timeouts_ge2[state_index];
        state_live    = {live_reg[NT+state_index], live_reg[state_index]};
      end
    end
  end

  // Liveness of a kept timeout that the write ahead set from a register
  reg [1:0] ahead_tmo_live;

  always @* begin
    ahead_tmo_live = live_tmo;
    for (state_index = 0; state_index < NT; state_index = state_index + 1) begin
      ahead_code = state_index[`ARD_ST_W-1:0] + 1'b1;
      if (ahead_tmo_state == ahead_code) begin
        ahead_tmo_live = {live_reg[NT+state_index], live_reg[state_index]};
      end
    end
  end

  // Build the new entry
  reg  [WR_W-1:0] new_rec_s;
  reg  [WR_W-1:0] new_rec_r;
  reg  [FE_W-1:0] new_entry;
  wire            kept_ge1;
  wire            kept_ge2;

  assign kept_ge1 = ahead_wrote ? ahead_tmo_ge1 : cand_tmo_ge1;
  assign kept_ge2 = ahead_wrote ? ahead_tmo_ge2 : cand_tmo_ge2;

  always @* begin
    new_rec_s = rec_s;
    new_rec_r = rec_r;
    new_entry = entry;

    if (do_host && host_keep) begin
      new_entry[`ARD_FE_STATE_LSB+:`ARD_ST_W] = host_state_arg;
      new_entry[`ARD_FE_HOST_LSB] = 1'b1;
      new_entry[`ARD_FE_RULE_LSB+:`ARD_RULE_W] = host_rule_arg;
      new_entry[`ARD_FE_TMO_LSB+:32] = host_tmo_arg;
    end else if (do_host) begin
      new_rec_s = {WR_W{1'b0}};
      new_rec_r = {WR_W{1'b0}};
      new_rec_s[`ARD_WR_UNKNOWN_LSB] = 1'b1;
      new_rec_r[`ARD_WR_UNKNOWN_LSB] = 1'b1;
      new_rec_s[`ARD_WR_SCALE_LSB+:4] = HOST_SCALE;
      new_rec_r[`ARD_WR_SCALE_LSB+:4] = HOST_SCALE;
      new_entry[`ARD_FE_STATE_LSB+:`ARD_ST_W] = host_state_arg;
      new_entry[`ARD_FE_HOST_LSB] = 1'b1;
      new_entry[`ARD_FE_RULE_LSB+:`ARD_RULE_W] = host_rule_arg;
      new_entry[`ARD_FE_TMO_LSB+:32] = host_tmo_arg;
    end else if (do_new) begin
      new_rec_s = {WR_W{1'b0}};
      new_rec_r = {WR_W{1'b0}};
      if (px_new) begin
        new_rec_s[`ARD_WR_END_LSB+:32] = seq_no;
        new_rec_s[`ARD_WR_MAXEND_LSB+:32] = seq_no;
        new_rec_s[`ARD_WR_MAXWIN_LSB+:32] = cookie_win;
        new_rec_s[`ARD_WR_SCALE_LSB+:4] = cookie_ws == `ARD_CK_WS_NONE ? 4'd0 : cookie_ws;
        new_rec_r[`ARD_WR_UNKNOWN_LSB] = 1'b1;
      end else if (is_tcp) begin
        new_rec_s[`ARD_WR_END_LSB+:32] = seq_end;
        new_rec_s[`ARD_WR_MAXEND_LSB+:32] = own_end_limit;
        new_rec_s[`ARD_WR_MAXWIN_LSB+:32] = own_wins_min1;
        new_rec_s[`ARD_WR_SCALE_LSB+:4] = own_scale;
        new_rec_r[`ARD_WR_UNKNOWN_LSB] = 1'b1;
      end
      new_entry[`ARD_FE_STATE_LSB+:`ARD_ST_W] = new_state;
      new_entry[`ARD_FE_HOST_LSB] = 1'b0;
      new_entry[`ARD_FE_RULE_LSB+:`ARD_RULE_W] = rule;
      new_entry[`ARD_FE_TMO_LSB+:32] = state_tmo;
    end else begin
      if (fill_s) begin
        new_rec_s[`ARD_WR_END_LSB+:32] = seq_end;
        new_rec_s[`ARD_WR_MAXEND_LSB+:32] = own_end_limit;
        new_rec_s[`ARD_WR_MAXWIN_LSB+:32] = own_wins_min1;
        new_rec_s[`ARD_WR_UNKNOWN_LSB] = 1'b0;
      end else begin
        if (end_s) begin
          new_rec_s[`ARD_WR_END_LSB+:32] = seq_end;
        end
        if (maxwin_s) begin
          new_rec_s[`ARD_WR_MAXWIN_LSB+:32] = own_wins;
        end
      end
      if (scale_s) begin
        new_rec_s[`ARD_WR_SCALE_LSB+:4] = own_scale;
      end
      if (fin_s_set) begin
        new_rec_s[`ARD_WR_FIN_LSB] = 1'b1;
        new_rec_s[`ARD_WR_FINEND_LSB+:32] = seq_end;
      end
      if (maxend_r) begin
        new_rec_r[`ARD_WR_MAXEND_LSB+:32] = own_ack_limit;
      end
      if (finack_r_set) begin
        new_rec_r[`ARD_WR_FINACK_LSB] = 1'b1;
      end
      new_entry[`ARD_FE_STATE_LSB+:`ARD_ST_W] = new_state;
      if (state_change) begin
        new_entry[`ARD_FE_TMO_LSB+:32] = state_tmo;
      end
    end

    // Proxy fields of a new entry, of a P8 and of a resent SYN
    if ((do_host && !host_keep) || do_new) begin
      new_entry[`ARD_FE_PXY_LSB] = px_new;
      new_entry[`ARD_FE_DELTA_LSB+:32] = px_new ? cookie : 32'd0;
      new_entry[`ARD_FE_MSSC_LSB+:2] = px_new ? cookie[`ARD_CK_MSSC_LSB+:2] : 2'd0;
      new_entry[`ARD_FE_CWS_LSB+:4] = px_new ? cookie_ws : 4'd0;
      new_entry[`ARD_FE_SENT_LSB+:32] = px_new ? now : 32'd0;
    end
    if (px_estab) begin
      new_entry[`ARD_FE_DELTA_LSB+:32] = estab_delta;
    end
    if (px_sent) begin
      new_entry[`ARD_FE_SENT_LSB+:32] = now;
    end

    // Fresh entries take this operation's stamps and side
    if ((do_host && !host_keep) || do_new) begin
      new_entry[`ARD_FE_KEY_LSB+:`ARD_CANON_W] = canon;
      new_entry[`ARD_FE_ORIG_LSB] = side;
      new_entry[`ARD_FE_FMARK_LSB] = fmark;
      new_entry[`ARD_FE_GEN_LSB+:`ARD_GEN_W] = gen;
    end
    if ((do_host && !host_keep) || do_new || refresh) begin
      new_entry[`ARD_FE_SEEN_LSB+:32] = now;
    end
    if (set_gen) begin
      new_entry[`ARD_FE_GEN_LSB+:`ARD_GEN_W] = gen;
    end
    new_entry[`ARD_FE_VALID_LSB] = !do_remove;

    if (side) begin
      new_entry[`ARD_FE_WR1_LSB+:WR_W] = new_rec_s;
      new_entry[`ARD_FE_WR0_LSB+:WR_W] = new_rec_r;
    end else begin
      new_entry[`ARD_FE_WR0_LSB+:WR_W] = new_rec_s;
      new_entry[`ARD_FE_WR1_LSB+:WR_W] = new_rec_r;
    end
  end

  // Timeout facts of the written entry for the operations behind
  wire fresh;
  wire kept_seen_fresh;

  assign fresh = (do_host && !host_keep) || do_new || refresh;
  assign kept_seen_fresh = ahead_wrote && ahead_seen_fresh;

  always @* begin
    if (do_host) begin
      wr_tmo_ge1 = host_tmo_ge1;
      wr_tmo_ge2 = |host_tmo_arg[31:1];
    end else if (do_new || state_change) begin
      wr_tmo_ge1 = state_tmo_ge1;
      wr_tmo_ge2 = state_tmo_ge2;
    end else begin
      wr_tmo_ge1 = kept_ge1;
      wr_tmo_ge2 = kept_ge2;
    end

    if (do_remove || !(do_update || do_new || do_host)) begin
      wr_live_at = 2'b00;
    end else if (do_host && host_keep) begin
      // A kept entry keeps its time, now against the host's timeout
      if (kept_seen_fresh) begin
        wr_live_at = late ? {wr_tmo_ge2, wr_tmo_ge1} : {wr_tmo_ge1, 1'b1};
      end else begin
        wr_live_at = live_host;
      end
    end else if (fresh) begin
      wr_live_at = {wr_tmo_ge1, 1'b1};
    end else if (kept_seen_fresh) begin
      // Seen one ahead, so the age is that operation's lag plus zero or one
      wr_live_at = late ? {wr_tmo_ge2, wr_tmo_ge1} : {wr_tmo_ge1, 1'b1};
    end else if (state_change) begin
      wr_live_at = state_live;
    end else if (ahead_wrote && ahead_tmo_set) begin
      wr_live_at = ahead_tmo_live;
    end else if (ahead_wrote && ahead_keep) begin
      // A host insert one ahead gave the kept entry its timeout without a new SEEN
      wr_live_at = live_ahead_host;
    end else begin
      wr_live_at = live_tmo;
    end
  end

  // Test the new entry for a flush against the stamps of each operation behind, which read
  // it from the write-back registers in their own stage. Each source of its rule and mark is
  // compared beforehand, so that those stages and the loop of the next operation start from a
  // register instead of a rule compare, and the loop ends in the select of the tests.
  reg     [   `ARD_RULE_W-1:0] flush_rule;
  reg     [`ARD_FT_BEHIND-1:0] behind_rule_host;
  reg     [`ARD_FT_BEHIND-1:0] behind_rule_own;
  reg     [`ARD_FT_BEHIND-1:0] behind_rule_ahead;
  reg     [`ARD_FT_BEHIND-1:0] behind_rule_cand;
  reg     [`ARD_FT_BEHIND-1:0] mark_differs_new;
  reg     [`ARD_FT_BEHIND-1:0] mark_differs_ahead;
  reg     [`ARD_FT_BEHIND-1:0] mark_differs_kept;
  reg     [`ARD_FT_BEHIND-1:0] mark_differs_cand;
  reg     [`ARD_FT_BEHIND-1:0] flushed_host_new;
  reg     [`ARD_FT_BEHIND-1:0] flushed_host_kept;
  reg     [`ARD_FT_BEHIND-1:0] flushed_own;
  reg     [`ARD_FT_BEHIND-1:0] flushed_ahead;
  reg     [`ARD_FT_BEHIND-1:0] flushed_cand;
  integer                      behind;

  always @* begin
    for (behind = 0; behind < `ARD_FT_BEHIND; behind = behind + 1) begin
      flush_rule = behind_frule[behind*`ARD_RULE_W+:`ARD_RULE_W];
      behind_rule_host[behind] = host_rule_arg == flush_rule;
      behind_rule_own[behind] = rule == flush_rule;
      behind_rule_ahead[behind] = ahead_entry[`ARD_FE_RULE_LSB+:`ARD_RULE_W] == flush_rule;
      behind_rule_cand[behind] = cand_entry[`ARD_FE_RULE_LSB+:`ARD_RULE_W] == flush_rule;
    end

    // Compare the marks of a new, a written and a read entry
    mark_differs_new   = behind_fmark ^ {`ARD_FT_BEHIND{fmark}};
    mark_differs_ahead = behind_fmark ^ {`ARD_FT_BEHIND{ahead_entry[`ARD_FE_FMARK_LSB]}};
    if (ahead_scanned) begin
      mark_differs_cand = behind_fmark ^ {`ARD_FT_BEHIND{ahead_fmark}};
    end else begin
      mark_differs_cand = behind_fmark ^ {`ARD_FT_BEHIND{cand_entry[`ARD_FE_FMARK_LSB]}};
    end
    mark_differs_kept = ahead_wrote ? mark_differs_ahead : mark_differs_cand;

    // Combine each rule source with its marks
    flushed_host_new = behind_rule_host & mark_differs_new;
    flushed_host_kept = behind_rule_host & mark_differs_kept;
    flushed_own = behind_rule_own & mark_differs_new;
    flushed_ahead = behind_rule_ahead & mark_differs_ahead;
    flushed_cand = behind_rule_cand & mark_differs_cand;

    // Select the tests of the written entry
    if (do_host && (!host_keep || do_new)) begin
      wr_flushed = flushed_host_new;
    end else if (do_host) begin
      wr_flushed = flushed_host_kept;
    end else if (do_new) begin
      wr_flushed = flushed_own;
    end else if (ahead_wrote) begin
      wr_flushed = flushed_ahead;
    end else begin
      wr_flushed = flushed_cand;
    end
  end

  assign wr_seen_fresh = fresh;
  assign wr_tmo_set = do_new || (do_update && state_change);
  assign wr_tmo_state = new_state;

  // Write location
  wire [SLOTS-1:0] target_way;
  wire             entry_write;

  assign entry_write = do_update || do_new || do_host || do_remove;
  assign target_way  = do_place ? place_way : hit_way;

  // Write enables and the facts the operations behind take
  reg [SLOTS-1:0] scan_removed;

  always @* begin
    wr_way = entry_write ? target_way : {SLOTS{1'b0}};
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      wr_wen[table_index] = (op_scan && op_access) || |wr_way[table_index*WAYS+:WAYS];
    end
    wr_entry = new_entry;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      scan_removed[slot] = (same_bucket[slot/WAYS] ? ahead_valid[slot] :
          images[slot*FE_W+`ARD_FE_VALID_LSB]) && !live_now[slot];
    end

    wr_end    = 2'b00;
    wr_maxend = 2'b00;
    wr_maxwin = 2'b00;
    wr_scale  = 2'b00;
    wr_finend = 2'b00;
    if (do_update) begin
      wr_end[side]     = fill_s || end_s;
      wr_maxend[side]  = fill_s;
      wr_maxwin[side]  = fill_s || maxwin_s;
      wr_scale[side]   = scale_s;
      wr_finend[side]  = fin_s_set;
      wr_maxend[!side] = maxend_r;
    end
  end

  assign wr_scan = op_scan && op_access;
  assign wr_scan_live = live_now;
  assign wr_new_key = do_place;
  assign wr_updated = do_update;
  assign wr_created = do_new;
  assign wr_host = do_host;
  assign wr_keep = do_host && host_keep;
  assign wr_estab = px_estab;
  assign wr_sent = px_sent || px_new;

  // Client's record as the entry holds it before the packet
  // A P2 sends its SYN from the entry it makes
  // verilator lint_off UNUSEDSIGNAL
  wire [FE_W-1:0] client_entry;
  wire [WR_W-1:0] rec_client;
  // verilator lint_on UNUSEDSIGNAL

  assign client_entry = px_new ? new_entry : entry;
  assign rec_client = client_entry[`ARD_FE_ORIG_LSB] ? client_entry[`ARD_FE_WR1_LSB+:WR_W] :
      client_entry[`ARD_FE_WR0_LSB+:WR_W];
  assign delta = px_estab ? estab_delta : entry[`ARD_FE_DELTA_LSB+:32];
  assign from_client = entry[`ARD_FE_ORIG_LSB] == side;
  assign client_end = rec_client[`ARD_WR_END_LSB+:32];
  assign client_maxwin = rec_client[`ARD_WR_MAXWIN_LSB+:32];
  assign client_scale = rec_client[`ARD_WR_SCALE_LSB+:4];
  assign client_mssc = client_entry[`ARD_FE_MSSC_LSB+:2];
  assign client_ws = client_entry[`ARD_FE_CWS_LSB+:4];
  assign px_stats = {
    px_estab && client_ws != `ARD_CK_WS_NONE,
    st_px_estab,
    st_px_rst,
    st_cookie_bad,
    st_cookie_valid,
    st_cookie_sent
  };
  assign stats = {
    scan_removed & {SLOTS{wr_scan}},
    st_remove,
    st_insert,
    st_out_of_state,
    st_collision,
    st_exception
  };

endmodule
