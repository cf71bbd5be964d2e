// Flow table

`include "ard_defs.vh"

module ard_ftab #(
    parameter BUCKETS = `ARD_FT_BUCKETS,
    parameter WAYS    = `ARD_FT_WAYS,
    parameter TABLES  = 4,
    parameter DELAY   = `ARD_FTAB_DELAY
) (
    input wire aclk,
    input wire aresetn,

    // Hashed operation and its classification, with the scanner index in hop_index
    input wire                       hop_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wire [     `ARD_OPB_W-1:0] hop_data,
    input wire [   `ARD_CANON_W-1:0] hop_canon,
    input wire                       hop_dir,
    input wire [4*`ARD_FT_BKT_W-1:0] hop_index,
    // The operation kind decides, so cls_valid is not needed
    input wire                       cls_valid,
    // verilator lint_on UNUSEDSIGNAL
    input wire [     `ARD_CLS_W-1:0] cls_data,

    // Policy and configuration
    input wire [                     1:0] policy_valid,
    input wire [        2*`ARD_GEN_W-1:0] policy_gen,
    input wire                            nopolicy_fwd,
    input wire                            collision_fwd,
    input wire [                    15:0] exc_fwd,
    input wire [32*`ARD_NUM_TIMEOUTS-1:0] timeouts,

    // Cookie of each operation, ARD_FTAB_DELAY after its hashed key
    // verilator lint_off UNUSEDSIGNAL
    input wire                  ck_valid,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`ARD_CKR_W-1:0] ck_data,

    // SYN proxy configuration
    input wire [    15:0] px_adv_mss,
    input wire [     3:0] px_adv_wscale,
    input wire [4*16-1:0] px_mss,
    input wire [    15:0] px_rst_gap,
    input wire [    31:0] px_resend,

    output wire init_done,

    // Verdicts
    output wire                  vd_valid,
    output wire                  vd_port,
    output wire [`ARD_SEQ_W-1:0] vd_seq,
    output wire [ `ARD_VD_W-1:0] vd_data,

    // Host flow command results
    output wire                   hres_valid,
    output wire [  `ARD_CS_W-1:0] hres_status,
    output wire [  `ARD_ST_W-1:0] hres_state,
    output wire [           31:0] hres_age,
    output wire [`ARD_RULE_W-1:0] hres_rule,
    output wire [           31:0] hres_timeout,

    // Response descriptor of a marked verdict
    output wire                 desc_valid,
    output wire                 desc_port,
    output wire [`ARD_DS_W-1:0] desc_data,

    output wire [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc
);

  `include "ard_ftab_fields.vh"

  localparam FE_W = `ARD_FE_W;
  localparam BK_W = WAYS * FE_W;
  localparam IMG_W = 4 * BK_W;
  localparam SLOTS = 4 * WAYS;
  localparam CANON_W = `ARD_CANON_W;
  localparam BKT_W = `ARD_FT_BKT_W;
  localparam CNT_W = $clog2(WAYS + 1);
  localparam NT = `ARD_NUM_TIMEOUTS;
  localparam RULE_W = `ARD_RULE_W;

  `include "ard_ftab_checks.vh"


  // Delay the hashed operation until its cookie arrives
  wire                       op_valid;
  wire [     `ARD_OPB_W-1:0] op_data;
  wire [   `ARD_CANON_W-1:0] op_canon;
  wire                       op_dir;
  wire [4*`ARD_FT_BKT_W-1:0] op_index;
  wire [     `ARD_CLS_W-1:0] op_cls;


  ard_ftab_delay #(
      .DELAY(DELAY)
  ) u_delay (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .hop_valid(hop_valid),
      .hop_data (hop_data),
      .hop_canon(hop_canon),
      .hop_dir  (hop_dir),
      .hop_index(hop_index),
      .cls_data (cls_data),
      .op_valid (op_valid),
      .op_data  (op_data),
      .op_canon (op_canon),
      .op_dir   (op_dir),
      .op_index (op_index),
      .op_cls   (op_cls)
  );

  // Registered configuration
  reg [32*NT-1:0] timeouts_reg;
  reg [   NT-1:0] timeouts_ge1_reg;
  reg [   NT-1:0] timeouts_ge2_reg;

  integer state_index;

  always @(posedge aclk) begin
    timeouts_reg <= timeouts;
    for (state_index = 0; state_index < NT; state_index = state_index + 1) begin
      timeouts_ge1_reg[state_index] <= timeouts[32*state_index+:32] != 32'd0;
      timeouts_ge2_reg[state_index] <= |timeouts[32*state_index+1+:31];
    end
  end
  // Operation context and its relations to the operations ahead
  wire [         CTX_W-1:0] ctx_f1;
  wire [         CTX_W-1:0] ctx_f2;
  wire [         CTX_W-1:0] ctx_f3;
  wire [         CTX_W-1:0] ctx_f4;
  wire [         CTX_W-1:0] ctx_u;
  wire [       CANON_W-1:0] canon_f2;
  wire [       CANON_W-1:0] canon_u;
  wire [       4*BKT_W-1:0] index_u;
  wire [         REL_W-1:0] rel_f1;
  wire [         REL_W-1:0] rel_f2;
  wire [         REL_W-1:0] rel_f3;
  wire [         REL_W-1:0] rel_f4;
  wire [         REL_W-1:0] rel_u;

  // Write-back registers of the update stage, and the same one cycle older
  wire [               3:0] wb_wen;
  wire [       4*BKT_W-1:0] wb_index;
  wire [         IMG_W-1:0] wb_image;
  wire [         SLOTS-1:0] wb_way;
  wire                      wb_scan;
  wire                      wb_new_key;
  wire [          FE_W-1:0] wb_entry;
  wire                      wb_updated;
  wire                      wb_created;
  wire                      wb_host;
  wire [               1:0] wb_wr_end;
  wire [               1:0] wb_wr_maxend;
  wire [               1:0] wb_wr_maxwin;
  wire [               1:0] wb_wr_scale;
  wire [               1:0] wb_wr_finend;
  wire [               1:0] wb_live_at;
  wire [`ARD_FT_BEHIND-1:0] wb_flushed;
  wire                      wb_seen_fresh;
  wire                      wb_tmo_set;
  wire [     `ARD_ST_W-1:0] wb_tmo_state;
  wire                      wb_tmo_ge1;
  wire                      wb_tmo_ge2;
  wire                      wb_keep;
  wire                      wb_estab;
  wire                      wb_sent;
  wire [               3:0] wb2_wen;
  wire [         IMG_W-1:0] wb2_image;
  wire [         SLOTS-1:0] wb_loop_valid;

  ard_ftab_ctx #(
      .BUCKETS   (BUCKETS),
      .CONTEXT_W (CTX_W),
      .RELATION_W(REL_W)
  ) u_ctx (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .hop_valid   (op_valid),
      .hop_data    (op_data),
      .cls_data    (op_cls),
      .hop_canon   (op_canon),
      .hop_dir     (op_dir),
      .hop_index   (op_index),
      .ck_data     (ck_data),
      .table_ready (init_done),
      .policy_valid(policy_valid),
      .policy_gen  (policy_gen),
      .exc_fwd     (exc_fwd),
      .wb_index    (wb_index),
      .ctx_f1      (ctx_f1),
      .ctx_f2      (ctx_f2),
      .ctx_f3      (ctx_f3),
      .ctx_f4      (ctx_f4),
      .ctx_u       (ctx_u),
      .canon_f2    (canon_f2),
      .canon_u     (canon_u),
      .index_u     (index_u),
      .rel_f1      (rel_f1),
      .rel_f2      (rel_f2),
      .rel_f3      (rel_f3),
      .rel_f4      (rel_f4),
      .rel_u       (rel_u)
  );

  // Buckets read from the RAMs
  wire [         IMG_W-1:0] ram_rd_data;



  // Forward the writes in flight and precompute the update stage inputs
  wire [         IMG_W-1:0] images_u;
  wire [         SLOTS-1:0] key_equal_u;
  wire [         SLOTS-1:0] live_u;
  wire [         SLOTS-1:0] cand_u;
  wire [          FE_W-1:0] cand_entry_u;
  wire [    `ARD_GEN_W-1:0] cand_gen_scanned_u;
  wire                      ahead_fmark_u;
  wire [       4*CNT_W-1:0] count_u;
  wire [       4*CNT_W-1:0] count_up_u;
  wire [       4*CNT_W-1:0] count_down_u;
  wire [               1:0] check_1_u;
  wire [               3:0] check_2_u;
  wire [               1:0] check_3_u;
  wire [               3:0] check_4_u;
  wire [               3:0] win_grows_u;
  wire [               1:0] end_grows_u;
  wire [               3:0] maxend_grows_u;
  wire [               1:0] fin_acked_u;
  wire [               1:0] ack_is_s_end_u;
  wire [               1:0] ack_is_r_end_u;
  wire [          2*NT-1:0] live_reg_u;
  wire [               1:0] live_tmo_u;
  wire                      tmo_ge1_u;
  wire                      tmo_ge2_u;
  wire [          2*32-1:0] wins_u;
  wire [          2*32-1:0] wins_min1_u;
  wire [          2*32-1:0] end_limit_u;
  wire [          2*32-1:0] ack_limit_u;
  wire [              31:0] new_delta_u;
  wire [               1:0] check_3_xs_u;
  wire [               3:0] check_4_xs_u;
  wire [               1:0] fin_acked_xs_u;
  wire [               1:0] ack_is_r_end_xs_u;
  wire [               3:0] maxend_grows_xs_u;
  wire [          2*32-1:0] ack_limit_xs_u;
  wire [               1:0] check_3_x1_u;
  wire [               3:0] check_4_x1_u;
  wire [               1:0] fin_acked_x1_u;
  wire [               1:0] ack_is_r_end_x1_u;
  wire [               3:0] maxend_grows_x1_u;
  wire [          2*32-1:0] ack_limit_x1_u;
  wire [               1:0] seq_c_end_u;
  wire [               1:0] cookie_delta_u;
  wire                      resend_due_u;
  wire                      p2_ack_is_r_end_u;
  wire [              31:0] new_delta_one_u;
  wire                      p2_maxend_grows_u;
  wire [               1:0] live_ahead_host_u;
  wire                      resend_zero_u;
  wire                      resend_one_u;
  wire [               1:0] live_host_u;

  wire [CHECK_FIELDS_W-1:0] check_u;

  ard_ftab_fwd #(
      .WAYS      (WAYS),
      .CNT_W     (CNT_W),
      .CONTEXT_W (CTX_W),
      .RELATION_W(REL_W),
      .CHECK_W   (CHECK_FIELDS_W)
  ) u_fwd (
      .aclk         (aclk),
      .ram_rd_data  (ram_rd_data),
      .ctx_f1       (ctx_f1),
      .ctx_f2       (ctx_f2),
      .ctx_f3       (ctx_f3),
      .ctx_f4       (ctx_f4),
      .ctx_u        (ctx_u),
      .rel_f1       (rel_f1),
      .rel_f2       (rel_f2),
      .rel_f3       (rel_f3),
      .rel_f4       (rel_f4),
      .rel_u        (rel_u),
      .canon_f2     (canon_f2),
      .timeouts_next(timeouts),
      .px_resend    (px_resend),
      .wb_wen       (wb_wen),
      .wb_image     (wb_image),
      .wb_valid     (wb_loop_valid),
      .wb_way       (wb_way),
      .wb_scan      (wb_scan),
      .wb_new_key   (wb_new_key),
      .wb_live_at   (wb_live_at),
      .wb_flushed   (wb_flushed[`ARD_FT_BEHIND-2:0]),
      .wb_entry     (wb_entry),
      .wb_updated   (wb_updated),
      .wb_created   (wb_created),
      .wb_host      (wb_host),
      .wb_wr_scale  (wb_wr_scale),
      .wb_keep      (wb_keep),
      .wb_estab     (wb_estab),
      .wb_sent      (wb_sent),
      .wb2_wen      (wb2_wen),
      .wb2_image    (wb2_image),
      .check_u      (check_u)
  );

  // Unpack the check results
  assign images_u = check_u[K_IMAGES+:4*WAYS*`ARD_FE_W];
  assign key_equal_u = check_u[K_KEY_EQUAL+:4*WAYS];
  assign live_u = check_u[K_LIVE+:4*WAYS];
  assign cand_u = check_u[K_CAND+:4*WAYS];
  assign cand_entry_u = check_u[K_CAND_ENTRY+:`ARD_FE_W];
  assign cand_gen_scanned_u = check_u[K_CAND_GEN_SCANNED+:`ARD_GEN_W];
  assign ahead_fmark_u = check_u[K_AHEAD_FMARK];
  assign count_u = check_u[K_COUNT+:4*CNT_W];
  assign count_up_u = check_u[K_COUNT_UP+:4*CNT_W];
  assign count_down_u = check_u[K_COUNT_DOWN+:4*CNT_W];
  assign check_1_u = check_u[K_CHECK_1+:2];
  assign check_2_u = check_u[K_CHECK_2+:4];
  assign check_3_u = check_u[K_CHECK_3+:2];
  assign check_4_u = check_u[K_CHECK_4+:4];
  assign win_grows_u = check_u[K_WIN_GROWS+:4];
  assign end_grows_u = check_u[K_END_GROWS+:2];
  assign maxend_grows_u = check_u[K_MAXEND_GROWS+:4];
  assign fin_acked_u = check_u[K_FIN_ACKED+:2];
  assign ack_is_s_end_u = check_u[K_ACK_IS_S_END+:2];
  assign ack_is_r_end_u = check_u[K_ACK_IS_R_END+:2];
  assign live_reg_u = check_u[K_LIVE_REG+:2*`ARD_NUM_TIMEOUTS];
  assign live_tmo_u = check_u[K_LIVE_TMO+:2];
  assign tmo_ge1_u = check_u[K_TMO_GE1];
  assign tmo_ge2_u = check_u[K_TMO_GE2];
  assign wins_u = check_u[K_WINS+:2*32];
  assign wins_min1_u = check_u[K_WINS_MIN1+:2*32];
  assign end_limit_u = check_u[K_END_LIMIT+:2*32];
  assign ack_limit_u = check_u[K_ACK_LIMIT+:2*32];
  assign new_delta_u = check_u[K_NEW_DELTA+:32];
  assign new_delta_one_u = check_u[K_NEW_DELTA_ONE+:32];
  assign check_3_xs_u = check_u[K_CHECK_3_XS+:2];
  assign check_4_xs_u = check_u[K_CHECK_4_XS+:4];
  assign fin_acked_xs_u = check_u[K_FIN_ACKED_XS+:2];
  assign ack_is_r_end_xs_u = check_u[K_ACK_IS_R_END_XS+:2];
  assign maxend_grows_xs_u = check_u[K_MAXEND_GROWS_XS+:4];
  assign ack_limit_xs_u = check_u[K_ACK_LIMIT_XS+:2*32];
  assign check_3_x1_u = check_u[K_CHECK_3_X1+:2];
  assign check_4_x1_u = check_u[K_CHECK_4_X1+:4];
  assign fin_acked_x1_u = check_u[K_FIN_ACKED_X1+:2];
  assign ack_is_r_end_x1_u = check_u[K_ACK_IS_R_END_X1+:2];
  assign maxend_grows_x1_u = check_u[K_MAXEND_GROWS_X1+:4];
  assign ack_limit_x1_u = check_u[K_ACK_LIMIT_X1+:2*32];
  assign seq_c_end_u = check_u[K_SEQ_C_END+:2];
  assign cookie_delta_u = check_u[K_COOKIE_DELTA+:2];
  assign resend_due_u = check_u[K_RESEND_DUE];
  assign resend_zero_u = check_u[K_RESEND_ZERO];
  assign resend_one_u = check_u[K_RESEND_ONE];
  assign live_host_u = check_u[K_LIVE_HOST+:2];
  assign p2_ack_is_r_end_u = check_u[K_P2_ACK_IS_R_END];
  assign p2_maxend_grows_u = check_u[K_P2_MAXEND_GROWS];
  assign live_ahead_host_u = check_u[K_LIVE_AHEAD_HOST+:2];


  // Update loop. The write one ahead comes straight from the write-back registers, and every
  // compare against it was made ahead of the loop, so the loop only selects.
  wire [                      3:0] upd_wen;
  wire [                IMG_W-1:0] upd_base;
  wire [                SLOTS-1:0] upd_way;
  wire [                SLOTS-1:0] upd_scan_live;
  wire                             upd_scan;
  wire                             upd_new_key;
  wire [                 FE_W-1:0] upd_entry;
  wire                             upd_updated;
  wire                             upd_created;
  wire                             upd_host;
  wire [                      1:0] upd_wr_end;
  wire [                      1:0] upd_wr_maxend;
  wire [                      1:0] upd_wr_maxwin;
  wire [                      1:0] upd_wr_scale;
  wire [                      1:0] upd_wr_finend;
  wire [                      1:0] upd_live_at;
  wire [       `ARD_FT_BEHIND-1:0] upd_flushed;
  wire                             upd_seen_fresh;
  wire                             upd_tmo_set;
  wire [            `ARD_ST_W-1:0] upd_tmo_state;
  wire                             upd_tmo_ge1;
  wire                             upd_tmo_ge2;
  wire                             upd_vd_fwd;
  wire [           `ARD_RSN_W-1:0] upd_vd_reason;
  wire [            `ARD_ST_W-1:0] upd_vd_state;
  wire [            `ARD_CS_W-1:0] upd_host_status;
  wire                             upd_host_hit;
  wire [            `ARD_ST_W-1:0] upd_hit_state;
  wire [                     31:0] upd_hit_seen;
  wire [               RULE_W-1:0] upd_hit_rule;
  wire [                     31:0] upd_hit_tmo;
  wire [                SLOTS+4:0] upd_stats;
  wire                             upd_keep;
  wire                             upd_estab;
  wire                             upd_sent;
  wire [            `ARD_DK_W-1:0] upd_desc_kind;
  wire                             upd_desc_gap;
  wire                             upd_xlate;
  wire                             upd_from_client;
  wire [                     31:0] upd_delta;
  wire [                     31:0] upd_client_end;
  wire [                     31:0] upd_client_maxwin;
  wire [                      3:0] upd_client_scale;
  wire [                      1:0] upd_client_mssc;
  wire [                      3:0] upd_client_ws;
  wire [                      5:0] upd_px_stats;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  wire [                SLOTS-1:0] view_key_equal;
  wire [                SLOTS-1:0] view_live;
  // verilator lint_on UNUSEDSIGNAL

  // Flush stamps of the operations behind, now in stages f4 to f1
  wire [`ARD_FT_BEHIND*RULE_W-1:0] behind_frule_u;
  wire [       `ARD_FT_BEHIND-1:0] behind_fmark_u;

  assign behind_frule_u = {
    ctx_f4[C_FRULE+:RULE_W],
    ctx_f3[C_FRULE+:RULE_W],
    ctx_f2[C_FRULE+:RULE_W],
    ctx_f1[C_FRULE+:RULE_W]
  };
  assign behind_fmark_u = {ctx_f4[C_FMARK], ctx_f3[C_FMARK], ctx_f2[C_FMARK], ctx_f1[C_FMARK]};

  ard_ftab_upd #(
      .WAYS  (WAYS),
      .TABLES(TABLES),
      .CNT_W (CNT_W)
  ) u_upd (
      .op_pkt          (ctx_u[C_PKT]),
      .op_insert       (ctx_u[C_INS]),
      .op_query        (ctx_u[C_QRY]),
      .op_delete       (ctx_u[C_DEL]),
      .op_scan         (ctx_u[C_SCAN]),
      .op_access       (ctx_u[C_ACC]),
      .exc_set         (ctx_u[C_EXC]),
      .exc_fwd_bit     (ctx_u[C_EXCFWD]),
      .policy_ok       (ctx_u[C_POLOK]),
      .nopolicy_fwd    (nopolicy_fwd),
      .collision_fwd   (collision_fwd),
      .stateless       (ctx_u[C_STATELESS]),
      .match           (ctx_u[C_MATCH]),
      .action          (ctx_u[C_ACT+:`ARD_ACT_W]),
      .rule            (ctx_u[C_RULE+:RULE_W]),
      .can_create      (ctx_u[C_CREATE]),
      .bad_cmd         (ctx_u[C_BAD]),
      .is_tcp          (ctx_u[C_TCP]),
      .is_udp          (ctx_u[C_UDP]),
      .is_icmp         (ctx_u[C_ICMP]),
      .syn             (ctx_u[C_SYN]),
      .ack             (ctx_u[C_ACK]),
      .rst             (ctx_u[C_RST]),
      .fin             (ctx_u[C_FIN]),
      .side            (ctx_u[C_DIR]),
      .own_scale       (ctx_u[C_SC+:4]),
      .seq_end         (ctx_u[C_END+:32]),
      .now             (ctx_u[C_NOW+:32]),
      .fmark           (ctx_u[C_FMARK]),
      .behind_frule    (behind_frule_u),
      .behind_fmark    (behind_fmark_u),
      .gen             (ctx_u[C_GEN+:`ARD_GEN_W]),
      .host_state_arg  (ctx_u[C_HSTATE+:`ARD_ST_W]),
      .host_tmo_arg    (ctx_u[C_HTMO+:32]),
      .host_rule_arg   (ctx_u[C_HRULE+:RULE_W]),
      .host_tmo_ge1    (ctx_u[C_HTGE1]),
      .canon           (canon_u),
      .lone_syn_tcp    (ctx_u[C_LSYN]),
      .cookie_ack      (ctx_u[C_CACK]),
      .cookie_ok       (ctx_u[C_CKOK]),
      .payload_zero    (ctx_u[C_PAYZ]),
      .seq_no          (ctx_u[C_SEQ+:32]),
      .cookie          (ctx_u[C_COOKIE+:32]),
      .cookie_ws       (ctx_u[C_CKWS+:4]),
      .cookie_win      (ctx_u[C_PWIN+:32]),
      .new_delta       (new_delta_u),
      .new_delta_one   (new_delta_one_u),
      .seq_c_end       (seq_c_end_u),
      .cookie_delta    (cookie_delta_u),
      .resend_due      (resend_due_u),
      .resend_zero     (resend_zero_u),
      .resend_one      (resend_one_u),
      .live_host       (live_host_u),
      .live_ahead_host (live_ahead_host_u),
      .p2_ack_is_r_end (p2_ack_is_r_end_u),
      .p2_maxend_grows (p2_maxend_grows_u),
      .images          (images_u),
      .key_equal       (key_equal_u),
      .live            (live_u),
      .cand            (cand_u),
      .cand_entry      (cand_entry_u),
      .cand_gen_scanned(cand_gen_scanned_u),
      .ahead_fmark     (ahead_fmark_u),
      .count           (count_u),
      .count_up        (count_up_u),
      .count_down      (count_down_u),
      .check_1         (check_1_u),
      .check_2         (check_2_u),
      .check_3         (check_3_u),
      .check_4         (check_4_u),
      .win_grows       (win_grows_u),
      .end_grows       (end_grows_u),
      .maxend_grows    (maxend_grows_u),
      .fin_acked       (fin_acked_u),
      .ack_is_s_end    (ack_is_s_end_u),
      .ack_is_r_end    (ack_is_r_end_u),
      .live_reg        (live_reg_u),
      .live_tmo        (live_tmo_u),
      .cand_tmo_ge1    (tmo_ge1_u),
      .cand_tmo_ge2    (tmo_ge2_u),
      .wins            (wins_u),
      .wins_min1       (wins_min1_u),
      .end_limit       (end_limit_u),
      .ack_limit       (ack_limit_u),
      .check_3_xs      (check_3_xs_u),
      .check_4_xs      (check_4_xs_u),
      .fin_acked_xs    (fin_acked_xs_u),
      .ack_is_r_end_xs (ack_is_r_end_xs_u),
      .maxend_grows_xs (maxend_grows_xs_u),
      .ack_limit_xs    (ack_limit_xs_u),
      .check_3_x1      (check_3_x1_u),
      .check_4_x1      (check_4_x1_u),
      .fin_acked_x1    (fin_acked_x1_u),
      .ack_is_r_end_x1 (ack_is_r_end_x1_u),
      .maxend_grows_x1 (maxend_grows_x1_u),
      .ack_limit_x1    (ack_limit_x1_u),
      .key_same        (rel_u[R_CEQ1]),
      .same_index      (rel_u[R_IDX1+:4]),
      .late            (rel_u[R_LATE1]),
      .timeouts        (timeouts_reg),
      .timeouts_ge1    (timeouts_ge1_reg),
      .timeouts_ge2    (timeouts_ge2_reg),
      .ahead_wen       (wb_wen),
      .ahead_image     (wb_image),
      .ahead_valid     (wb_loop_valid),
      .ahead_way       (wb_way),
      .ahead_scan      (wb_scan),
      .ahead_new_key   (wb_new_key),
      .ahead_entry     (wb_entry),
      .ahead_updated   (wb_updated),
      .ahead_created   (wb_created),
      .ahead_host      (wb_host),
      .ahead_wr_end    (wb_wr_end),
      .ahead_wr_maxend (wb_wr_maxend),
      .ahead_wr_maxwin (wb_wr_maxwin),
      .ahead_wr_scale  (wb_wr_scale),
      .ahead_wr_finend (wb_wr_finend),
      .ahead_live_at   (wb_live_at),
      .ahead_flushed   (wb_flushed[`ARD_FT_BEHIND-1]),
      .ahead_seen_fresh(wb_seen_fresh),
      .ahead_tmo_set   (wb_tmo_set),
      .ahead_tmo_state (wb_tmo_state),
      .ahead_tmo_ge1   (wb_tmo_ge1),
      .ahead_tmo_ge2   (wb_tmo_ge2),
      .ahead_keep      (wb_keep),
      .ahead_estab     (wb_estab),
      .ahead_sent      (wb_sent),
      .wr_wen          (upd_wen),
      .wr_base         (upd_base),
      .wr_way          (upd_way),
      .wr_scan_live    (upd_scan_live),
      .wr_scan         (upd_scan),
      .wr_new_key      (upd_new_key),
      .wr_entry        (upd_entry),
      .wr_updated      (upd_updated),
      .wr_created      (upd_created),
      .wr_host         (upd_host),
      .wr_end          (upd_wr_end),
      .wr_maxend       (upd_wr_maxend),
      .wr_maxwin       (upd_wr_maxwin),
      .wr_scale        (upd_wr_scale),
      .wr_finend       (upd_wr_finend),
      .wr_live_at      (upd_live_at),
      .wr_flushed      (upd_flushed),
      .wr_seen_fresh   (upd_seen_fresh),
      .wr_tmo_set      (upd_tmo_set),
      .wr_tmo_state    (upd_tmo_state),
      .wr_tmo_ge1      (upd_tmo_ge1),
      .wr_tmo_ge2      (upd_tmo_ge2),
      .wr_keep         (upd_keep),
      .wr_estab        (upd_estab),
      .wr_sent         (upd_sent),
      .vd_fwd          (upd_vd_fwd),
      .vd_reason       (upd_vd_reason),
      .vd_state        (upd_vd_state),
      .host_status     (upd_host_status),
      .host_hit        (upd_host_hit),
      .hit_state       (upd_hit_state),
      .hit_seen        (upd_hit_seen),
      .hit_rule        (upd_hit_rule),
      .hit_tmo         (upd_hit_tmo),
      .stats           (upd_stats),
      .desc_kind       (upd_desc_kind),
      .desc_gap        (upd_desc_gap),
      .xlate           (upd_xlate),
      .from_client     (upd_from_client),
      .delta           (upd_delta),
      .client_end      (upd_client_end),
      .client_maxwin   (upd_client_maxwin),
      .client_scale    (upd_client_scale),
      .client_mssc     (upd_client_mssc),
      .client_ws       (upd_client_ws),
      .px_stats        (upd_px_stats),
      .view_key_equal  (view_key_equal),
      .view_live       (view_live)
  );

  // Bucket RAMs, swept empty after reset, and the write-back stage
  ard_ftab_store #(
      .BUCKETS(BUCKETS),
      .WAYS   (WAYS),
      .TABLES (TABLES)
  ) u_store (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .rd_index      (op_index),
      .ram_rd_data   (ram_rd_data),
      .init_done     (init_done),
      .index_u       (index_u),
      .upd_base      (upd_base),
      .upd_scan_live (upd_scan_live),
      .upd_new_key   (upd_new_key),
      .upd_entry     (upd_entry),
      .upd_wr_end    (upd_wr_end),
      .upd_wr_maxend (upd_wr_maxend),
      .upd_wr_maxwin (upd_wr_maxwin),
      .upd_wr_scale  (upd_wr_scale),
      .upd_wr_finend (upd_wr_finend),
      .upd_live_at   (upd_live_at),
      .upd_flushed   (upd_flushed),
      .upd_seen_fresh(upd_seen_fresh),
      .upd_tmo_set   (upd_tmo_set),
      .upd_tmo_state (upd_tmo_state),
      .upd_tmo_ge1   (upd_tmo_ge1),
      .upd_tmo_ge2   (upd_tmo_ge2),
      .upd_wen       (upd_wen),
      .upd_way       (upd_way),
      .upd_scan      (upd_scan),
      .upd_updated   (upd_updated),
      .upd_created   (upd_created),
      .upd_host      (upd_host),
      .upd_keep      (upd_keep),
      .upd_estab     (upd_estab),
      .upd_sent      (upd_sent),
      .scan_fmark    (ctx_u[C_FMARK]),
      .scan_gen      (ctx_u[C_GEN+:`ARD_GEN_W]),
      .wb_wen        (wb_wen),
      .wb_index      (wb_index),
      .wb_image      (wb_image),
      .wb_way        (wb_way),
      .wb_scan       (wb_scan),
      .wb_new_key    (wb_new_key),
      .wb_entry      (wb_entry),
      .wb_updated    (wb_updated),
      .wb_created    (wb_created),
      .wb_host       (wb_host),
      .wb_wr_end     (wb_wr_end),
      .wb_wr_maxend  (wb_wr_maxend),
      .wb_wr_maxwin  (wb_wr_maxwin),
      .wb_wr_scale   (wb_wr_scale),
      .wb_wr_finend  (wb_wr_finend),
      .wb_live_at    (wb_live_at),
      .wb_flushed    (wb_flushed),
      .wb_seen_fresh (wb_seen_fresh),
      .wb_tmo_set    (wb_tmo_set),
      .wb_tmo_state  (wb_tmo_state),
      .wb_tmo_ge1    (wb_tmo_ge1),
      .wb_tmo_ge2    (wb_tmo_ge2),
      .wb_keep       (wb_keep),
      .wb_estab      (wb_estab),
      .wb_sent       (wb_sent),
      .wb2_wen       (wb2_wen),
      .wb2_image     (wb2_image),
      .wb_loop_valid (wb_loop_valid)
  );

  // Verdicts, host results and statistics, padded to the fixed latency
  wire [RULE_W-1:0] vd_rule;

  assign vd_rule = (upd_vd_reason == `ARD_RSN_EXCEPTION || upd_vd_reason == `ARD_RSN_NO_POLICY) ?
      `ARD_RULE_NONE : ctx_u[C_RULE+:RULE_W];

  ard_ftab_out #(
      .WAYS(WAYS)
  ) u_out (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .op_pkt       (ctx_u[C_PKT]),
      .op_host      (ctx_u[C_INS] || ctx_u[C_QRY] || ctx_u[C_DEL]),
      .port         (ctx_u[C_PORT]),
      .pseq         (ctx_u[C_PSEQ+:`ARD_SEQ_W]),
      .verdict      ({{(`ARD_VD_W - 22) {1'b0}}, upd_vd_state, vd_rule, upd_vd_reason, upd_vd_fwd}),
      .host_status  (upd_host_status),
      .host_hit     (upd_host_hit),
      .hit_state    (upd_hit_state),
      .hit_seen     (upd_hit_seen),
      .hit_rule     (upd_hit_rule),
      .hit_tmo      (upd_hit_tmo),
      .now          (ctx_u[C_NOW+:32]),
      .stats        (upd_stats),
      .desc_kind    (upd_desc_kind),
      .desc_gap     (upd_desc_gap),
      .xlate        (upd_xlate),
      .from_client  (upd_from_client),
      .delta        (upd_delta),
      .client_end   (upd_client_end),
      .client_maxwin(upd_client_maxwin),
      .client_scale (upd_client_scale),
      .client_mssc  (upd_client_mssc),
      .client_ws    (upd_client_ws),
      .px_stats     (upd_px_stats),
      .canon        (canon_u),
      .side         (ctx_u[C_DIR]),
      .seq_no       (ctx_u[C_SEQ+:32]),
      .ack_no       (ctx_u[C_ACKNO+:32]),
      .win          (ctx_u[C_WIN+:16]),
      .cookie       (ctx_u[C_COOKIE+:32]),
      .wscale_ok    (ctx_u[C_WSOK]),
      .wscale       (ctx_u[C_SC+:4]),
      .l4_offset    (ctx_u[C_L4OFF+:8]),
      .checksum     (ctx_u[C_CSUM+:16]),
      .vlans        (ctx_u[C_NVLAN+:2]),
      .adv_mss      (px_adv_mss),
      .adv_wscale   (px_adv_wscale),
      .mss_class    (px_mss),
      .rst_gap      (px_rst_gap),
      .vd_valid     (vd_valid),
      .vd_port      (vd_port),
      .vd_seq       (vd_seq),
      .vd_data      (vd_data),
      .hres_valid   (hres_valid),
      .hres_status  (hres_status),
      .hres_state   (hres_state),
      .hres_age     (hres_age),
      .hres_rule    (hres_rule),
      .hres_timeout (hres_timeout),
      .stat_inc     (stat_inc),
      .desc_valid   (desc_valid),
      .desc_port    (desc_port),
      .desc_data    (desc_data)
  );

endmodule
