// Flow table check stage ahead of the update loop

`include "ard_defs.vh"

module ard_ftab_precheck #(
    parameter WAYS       = `ARD_FT_WAYS,
    parameter CNT_W      = 4,
    parameter CONTEXT_W  = 375,
    parameter RELATION_W = 34,
    parameter CHECK_W    = 24613
) (
    input wire aclk,

    // Context and relations of this stage and the ones around it
    // verilator lint_off UNUSEDSIGNAL
    input wire [ CONTEXT_W-1:0] ctx_f3,
    input wire [ CONTEXT_W-1:0] ctx_f4,
    input wire [ CONTEXT_W-1:0] ctx_u,
    input wire [RELATION_W-1:0] rel_f4,
    input wire [RELATION_W-1:0] rel_u,
    // verilator lint_on UNUSEDSIGNAL
    input wire [          31:0] px_resend,

    // Stage f3 results, registered here
    input wire [    4*WAYS*`ARD_FE_W-1:0] images_f3,
    input wire [              4*WAYS-1:0] key_equal_f3,
    input wire [              4*WAYS-1:0] live_f3,
    input wire [              4*WAYS-1:0] live_ahead_f3,
    input wire [              4*WAYS-1:0] cand_f3,
    input wire [           `ARD_FE_W-1:0] cand_entry_f3,
    input wire [                3*32-1:0] wins_f3,
    input wire [                3*32-1:0] wins_min1_f3,
    input wire [                3*32-1:0] end_limit_f3,
    input wire [                3*32-1:0] ack_limit_f3,
    input wire [34*`ARD_NUM_TIMEOUTS-1:0] timeout_margin_f3,
    input wire [34*`ARD_NUM_TIMEOUTS-1:0] timeout_margin_next_f3,
    input wire [                    31:0] cand_delta_f3,
    input wire [                    31:0] cand_sent_f3,

    // Write of the write-back stage, two ahead of this one
    input wire [                 3:0] wb_wen,
    input wire [4*WAYS*`ARD_FE_W-1:0] wb_image,
    input wire [          4*WAYS-1:0] wb_valid,
    input wire [          4*WAYS-1:0] wb_way,
    input wire                        wb_scan,
    input wire                        wb_new_key,
    input wire [                 1:0] wb_live_at,
    input wire                        wb_flushed,
    input wire [       `ARD_FE_W-1:0] wb_entry,
    input wire                        wb_updated,
    input wire                        wb_created,
    input wire                        wb_host,
    input wire [                 1:0] wb_wr_scale,
    input wire                        wb_keep,
    input wire                        wb_estab,
    input wire                        wb_sent,

    // Results for the update stage
    output wire [CHECK_W-1:0] check_u
);

  `include "ard_ftab_fields.vh"
  `include "ard_adders.vh"
  `include "ard_ftab_checks.vh"

  localparam FE_W = `ARD_FE_W;
  localparam BK_W = WAYS * FE_W;
  localparam IMG_W = 4 * BK_W;
  localparam SLOTS = 4 * WAYS;
  localparam NT = `ARD_NUM_TIMEOUTS;

  integer                           table_index;
  integer                           slot;

  // Results for the update stage
  reg     [   4*WAYS*`ARD_FE_W-1:0] images_u;
  reg     [             4*WAYS-1:0] key_equal_u;
  reg     [             4*WAYS-1:0] live_u;
  reg     [             4*WAYS-1:0] cand_u;
  reg     [          `ARD_FE_W-1:0] cand_entry_u;
  reg     [         `ARD_GEN_W-1:0] cand_gen_scanned_u;
  reg                               ahead_fmark_u;
  reg     [            4*CNT_W-1:0] count_u;
  reg     [            4*CNT_W-1:0] count_up_u;
  reg     [            4*CNT_W-1:0] count_down_u;
  reg     [                    1:0] check_1_u;
  reg     [                    3:0] check_2_u;
  reg     [                    1:0] check_3_u;
  reg     [                    3:0] check_4_u;
  reg     [                    3:0] win_grows_u;
  reg     [                    1:0] end_grows_u;
  reg     [                    3:0] maxend_grows_u;
  reg     [                    1:0] fin_acked_u;
  reg     [                    1:0] ack_is_s_end_u;
  reg     [                    1:0] ack_is_r_end_u;
  reg     [2*`ARD_NUM_TIMEOUTS-1:0] live_reg_u;
  reg     [                    1:0] live_tmo_u;
  reg                               tmo_ge1_u;
  reg                               tmo_ge2_u;
  reg     [               2*32-1:0] wins_u;
  reg     [               2*32-1:0] wins_min1_u;
  reg     [               2*32-1:0] end_limit_u;
  reg     [               2*32-1:0] ack_limit_u;

  // SYN proxy: delta of a P8, the translated checks and the compares of P5
  reg     [                   31:0] new_delta_u;
  reg     [                   31:0] new_delta_one_u;
  reg     [                    1:0] check_3_xs_u;
  reg     [                    3:0] check_4_xs_u;
  reg     [                    1:0] fin_acked_xs_u;
  reg     [                    1:0] ack_is_r_end_xs_u;
  reg     [                    3:0] maxend_grows_xs_u;
  reg     [               2*32-1:0] ack_limit_xs_u;
  reg     [                    1:0] check_3_x1_u;
  reg     [                    3:0] check_4_x1_u;
  reg     [                    1:0] fin_acked_x1_u;
  reg     [                    1:0] ack_is_r_end_x1_u;
  reg     [                    3:0] maxend_grows_x1_u;
  reg     [               2*32-1:0] ack_limit_x1_u;
  reg     [                    1:0] seq_c_end_u;
  reg     [                    1:0] cookie_delta_u;
  reg                               resend_due_u;
  reg                               resend_zero_u;
  reg                               resend_one_u;
  reg     [                    1:0] live_host_u;

  // Checks against the record that a P2 one ahead writes, and the liveness under the
  // timeout that a host insert one ahead gives a kept entry
  reg                               p2_ack_is_r_end_u;
  reg                               p2_maxend_grows_u;
  reg     [                    1:0] live_ahead_host_u;

  // Pack the results
  assign check_u[K_IMAGES+:4*WAYS*`ARD_FE_W] = images_u;
  assign check_u[K_KEY_EQUAL+:4*WAYS] = key_equal_u;
  assign check_u[K_LIVE+:4*WAYS] = live_u;
  assign check_u[K_CAND+:4*WAYS] = cand_u;
  assign check_u[K_CAND_ENTRY+:`ARD_FE_W] = cand_entry_u;
  assign check_u[K_CAND_GEN_SCANNED+:`ARD_GEN_W] = cand_gen_scanned_u;
  assign check_u[K_AHEAD_FMARK] = ahead_fmark_u;
  assign check_u[K_COUNT+:4*CNT_W] = count_u;
  assign check_u[K_COUNT_UP+:4*CNT_W] = count_up_u;
  assign check_u[K_COUNT_DOWN+:4*CNT_W] = count_down_u;
  assign check_u[K_CHECK_1+:2] = check_1_u;
  assign check_u[K_CHECK_2+:4] = check_2_u;
  assign check_u[K_CHECK_3+:2] = check_3_u;
  assign check_u[K_CHECK_4+:4] = check_4_u;
  assign check_u[K_WIN_GROWS+:4] = win_grows_u;
  assign check_u[K_END_GROWS+:2] = end_grows_u;
  assign check_u[K_MAXEND_GROWS+:4] = maxend_grows_u;
  assign check_u[K_FIN_ACKED+:2] = fin_acked_u;
  assign check_u[K_ACK_IS_S_END+:2] = ack_is_s_end_u;
  assign check_u[K_ACK_IS_R_END+:2] = ack_is_r_end_u;
  assign check_u[K_LIVE_REG+:2*`ARD_NUM_TIMEOUTS] = live_reg_u;
  assign check_u[K_LIVE_TMO+:2] = live_tmo_u;
  assign check_u[K_TMO_GE1] = tmo_ge1_u;
  assign check_u[K_TMO_GE2] = tmo_ge2_u;
  assign check_u[K_WINS+:2*32] = wins_u;
  assign check_u[K_WINS_MIN1+:2*32] = wins_min1_u;
  assign check_u[K_END_LIMIT+:2*32] = end_limit_u;
  assign check_u[K_ACK_LIMIT+:2*32] = ack_limit_u;
  assign check_u[K_NEW_DELTA+:32] = new_delta_u;
  assign check_u[K_NEW_DELTA_ONE+:32] = new_delta_one_u;
  assign check_u[K_CHECK_3_XS+:2] = check_3_xs_u;
  assign check_u[K_CHECK_4_XS+:4] = check_4_xs_u;
  assign check_u[K_FIN_ACKED_XS+:2] = fin_acked_xs_u;
  assign check_u[K_ACK_IS_R_END_XS+:2] = ack_is_r_end_xs_u;
  assign check_u[K_MAXEND_GROWS_XS+:4] = maxend_grows_xs_u;
  assign check_u[K_ACK_LIMIT_XS+:2*32] = ack_limit_xs_u;
  assign check_u[K_CHECK_3_X1+:2] = check_3_x1_u;
  assign check_u[K_CHECK_4_X1+:4] = check_4_x1_u;
  assign check_u[K_FIN_ACKED_X1+:2] = fin_acked_x1_u;
  assign check_u[K_ACK_IS_R_END_X1+:2] = ack_is_r_end_x1_u;
  assign check_u[K_MAXEND_GROWS_X1+:4] = maxend_grows_x1_u;
  assign check_u[K_ACK_LIMIT_X1+:2*32] = ack_limit_x1_u;
  assign check_u[K_SEQ_C_END+:2] = seq_c_end_u;
  assign check_u[K_COOKIE_DELTA+:2] = cookie_delta_u;
  assign check_u[K_RESEND_DUE] = resend_due_u;
  assign check_u[K_RESEND_ZERO] = resend_zero_u;
  assign check_u[K_RESEND_ONE] = resend_one_u;
  assign check_u[K_LIVE_HOST+:2] = live_host_u;
  assign check_u[K_P2_ACK_IS_R_END] = p2_ack_is_r_end_u;
  assign check_u[K_P2_MAXEND_GROWS] = p2_maxend_grows_u;
  assign check_u[K_LIVE_AHEAD_HOST+:2] = live_ahead_host_u;

  // Order the records read as {other side, own side} a stage early, so that the side does
  // not steer the operands of the window checks
  reg [2*`ARD_WR_W-1:0] read_records_f4;

  always @(posedge aclk) begin
    if (ctx_f3[C_DIR]) begin
      read_records_f4 <= {
        cand_entry_f3[`ARD_FE_WR0_LSB+:`ARD_WR_W], cand_entry_f3[`ARD_FE_WR1_LSB+:`ARD_WR_W]
      };
    end else begin
      read_records_f4 <= {
        cand_entry_f3[`ARD_FE_WR1_LSB+:`ARD_WR_W], cand_entry_f3[`ARD_FE_WR0_LSB+:`ARD_WR_W]
      };
    end
  end

  reg [     31:0] now_next_f4;
  reg [34*NT-1:0] timeout_margin_f4;
  reg [34*NT-1:0] timeout_margin_next_f4;
  reg [IMG_W-1:0] images_f4;
  reg [SLOTS-1:0] key_equal_f4;
  reg [SLOTS-1:0] live_f4;
  reg [SLOTS-1:0] live_ahead_f4;
  reg [SLOTS-1:0] cand_f4;
  reg [ FE_W-1:0] cand_entry_f4;
  reg [ 3*32-1:0] wins_f4;
  reg [ 3*32-1:0] wins_min1_f4;
  reg [ 3*32-1:0] end_limit_f4;
  reg [ 3*32-1:0] ack_limit_f4;

  always @(posedge aclk) begin
    now_next_f4            <= ctx_f3[C_NOW+:32] + 32'd1;
    timeout_margin_f4      <= timeout_margin_f3;
    timeout_margin_next_f4 <= timeout_margin_next_f3;
    images_f4              <= images_f3;
    key_equal_f4           <= key_equal_f3;
    live_f4                <= live_f3;
    live_ahead_f4          <= live_ahead_f3;
    cand_f4                <= cand_f3;
    cand_entry_f4          <= cand_entry_f3;
    wins_f4                <= wins_f3;
    wins_min1_f4           <= wins_min1_f3;
    end_limit_f4           <= end_limit_f3;
    ack_limit_f4           <= ack_limit_f3;
  end

  // Take the write two ahead and precompute every check
  reg  [   IMG_W-1:0] images_f4_fwd;
  wire [   SLOTS-1:0] key_equal_f4_fix;
  wire [   SLOTS-1:0] live_f4_fix;
  wire [   SLOTS-1:0] live_ahead_f4_fix;
  wire                two_ahead_wrote;
  wire [         3:0] same_bucket_f4;
  wire                two_ahead_scale;
  wire                two_ahead_scanned;
  reg  [    FE_W-1:0] cand_entry_f4_fix;
  reg  [`ARD_GEN_W:0] scanned_bits;
  reg  [         3:0] cand_table_f4;

  assign same_bucket_f4 = wb_wen & rel_f4[R_IDX2+:4];

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      if (same_bucket_f4[table_index]) begin
        images_f4_fwd[table_index*BK_W+:BK_W] = wb_image[table_index*BK_W+:BK_W];
      end else begin
        images_f4_fwd[table_index*BK_W+:BK_W] = images_f4[table_index*BK_W+:BK_W];
      end
    end
  end

  ard_ftab_fix #(
      .WAYS(WAYS)
  ) u_fix_f4 (
      .key_equal_in  (key_equal_f4),
      .live_in       (live_f4),
      .live_ahead_in (live_ahead_f4),
      .same_bucket   (same_bucket_f4),
      .wr_way        (wb_way),
      .wr_scan       (wb_scan),
      .wr_new_key    (wb_new_key),
      .wr_live_at    (wb_live_at),
      .wr_flushed    (wb_flushed),
      .wr_valid      (wb_valid),
      .key_same      (rel_f4[R_CEQ2]),
      .late          (rel_f4[R_LATE2]),
      .late_ahead    (rel_f4[R_LATE2] && !rel_f4[R_LATE1]),
      .key_equal_out (key_equal_f4_fix),
      .live_out      (live_f4_fix),
      .live_ahead_out(live_ahead_f4_fix)
  );

  // Candidate entry as the write two ahead left it
  assign two_ahead_wrote = rel_f4[R_CEQ2] && (wb_updated || wb_created || wb_host);
  assign two_ahead_scale = rel_f4[R_CEQ2] && (wb_created || (wb_host && !wb_keep) ||
      (wb_updated && wb_wr_scale[ctx_f4[C_DIR]]));
  assign two_ahead_scanned = wb_scan && |(same_bucket_f4 & cand_table_f4);

  always @* begin
    scanned_bits = {(`ARD_GEN_W + 1) {1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (cand_f4[slot]) begin
        scanned_bits = scanned_bits | {
          wb_image[slot*FE_W+`ARD_FE_GEN_LSB+:`ARD_GEN_W], wb_image[slot*FE_W+`ARD_FE_FMARK_LSB]
        };
      end
    end
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      cand_table_f4[table_index] = |cand_f4[table_index*WAYS+:WAYS];
    end
    cand_entry_f4_fix = cand_entry_f4;
    if (two_ahead_wrote) begin
      cand_entry_f4_fix = wb_entry;
    end else if (two_ahead_scanned) begin
      cand_entry_f4_fix[`ARD_FE_GEN_LSB+:`ARD_GEN_W] = scanned_bits[`ARD_GEN_W:1];
      cand_entry_f4_fix[`ARD_FE_FMARK_LSB] = scanned_bits[0];
    end
  end

  // Own values for the stored scale and for the scale one ahead
  wire [2*32-1:0] wins_f4_sel;
  wire [2*32-1:0] wins_min1_f4_sel;
  wire [2*32-1:0] end_limit_f4_sel;
  wire [2*32-1:0] ack_limit_f4_sel;

  assign wins_f4_sel = {wins_f4[64+:32], two_ahead_scale ? wins_f4[32+:32] : wins_f4[0+:32]};
  assign wins_min1_f4_sel = {
    wins_min1_f4[64+:32], two_ahead_scale ? wins_min1_f4[32+:32] : wins_min1_f4[0+:32]
  };
  assign end_limit_f4_sel = {
    end_limit_f4[64+:32], two_ahead_scale ? end_limit_f4[32+:32] : end_limit_f4[0+:32]
  };
  assign ack_limit_f4_sel = {
    ack_limit_f4[64+:32], two_ahead_scale ? ack_limit_f4[32+:32] : ack_limit_f4[0+:32]
  };

  // Scale of the operation one ahead, as the write before it settles it
  wire one_ahead_scale;

  assign one_ahead_scale = rel_u[R_CEQ1] && (wb_created || (wb_host && !wb_keep) ||
      (wb_updated && wb_wr_scale[ctx_u[C_DIR]]));

  // Deltas and sums formed a stage early
  reg  [31:0] new_delta_f4;
  reg  [31:0] ack_stored_f4;
  reg  [31:0] ack_two_ahead_f4;
  reg  [31:0] ack_one_ahead_f4;
  reg  [31:0] since_sent_f4;
  reg  [31:0] new_delta_two_f4;

  // A P2 one or two ahead writes its cookie as DELTA, which the entry read here does not hold
  // yet. Both deltas are formed a stage early and picked here and in the update stage.
  wire        two_ahead_made;
  wire [31:0] new_delta_fix_f4;

  assign two_ahead_made   = rel_f4[R_CEQ2] && wb_created && wb_entry[`ARD_FE_PXY_LSB];
  assign new_delta_fix_f4 = two_ahead_made ? new_delta_two_f4 : new_delta_f4;

  // Delta that a P8 two ahead writes, as its update stage picks it
  wire [31:0] two_ahead_delta_f3;

  assign two_ahead_delta_f3 = (rel_u[R_CEQ1] && wb_created && wb_entry[`ARD_FE_PXY_LSB]) ?
      new_delta_one_u : new_delta_u;

  // Translate the acknowledgment of a client's packet a stage early, by the stored delta and
  // by the deltas that a P8 one or two ahead may write
  always @(posedge aclk) begin
    new_delta_f4     <= sum_split(ctx_f3[C_SEQ+:32], ~cand_delta_f3, 1'b1);
    new_delta_two_f4 <= sum_split(ctx_f3[C_SEQ+:32], ~ctx_u[C_COOKIE+:32], 1'b1);
    ack_stored_f4    <= sum_split(ctx_f3[C_ACKNO+:32], cand_delta_f3, 1'b0);
    since_sent_f4    <= sum_split(ctx_f3[C_NOW+:32], ~cand_sent_f3, 1'b1);
    ack_two_ahead_f4 <= sum_split(ctx_f3[C_ACKNO+:32], two_ahead_delta_f3, 1'b0);
    ack_one_ahead_f4 <= sum_split(ctx_f3[C_ACKNO+:32], new_delta_fix_f4, 1'b0);
  end

  wire        two_ahead_estab;
  wire [31:0] delta_stored;
  wire [31:0] delta_read;
  wire [31:0] delta_written;
  wire [31:0] ack_stored;

  assign two_ahead_estab = rel_f4[R_CEQ2] && wb_updated && wb_estab;
  assign delta_stored = cand_entry_f4_fix[`ARD_FE_DELTA_LSB+:32];
  assign delta_read = cand_entry_f4[`ARD_FE_DELTA_LSB+:32];
  assign delta_written = wb_entry[`ARD_FE_DELTA_LSB+:32];
  assign ack_stored = two_ahead_estab ? ack_two_ahead_f4 : ack_stored_f4;

  // Values the operation one ahead writes into the other record, translated when it is a
  // client's packet of a proxied entry. The limit is picked as it is registered, so that no
  // select sits in front of the compares.
  reg  [2*32-1:0] ahead_ack_limit_u;

  // Window and age checks
  wire [     1:0] check_1_f4;
  wire [     3:0] check_2_f4;
  wire [     1:0] check_3_f4;
  wire [     3:0] check_4_f4;
  wire [     3:0] win_grows_f4;
  wire [     1:0] end_grows_f4;
  wire [     3:0] maxend_grows_f4;
  wire [     1:0] fin_acked_f4;
  wire [     1:0] ack_is_s_end_f4;
  wire [     1:0] ack_is_r_end_f4;
  wire [2*NT-1:0] live_reg_f4;
  wire [     1:0] live_tmo_f4;
  wire            tmo_ge1_f4;
  wire            tmo_ge2_f4;
  wire [     1:0] live_host_f4;
  wire [     1:0] live_ahead_host_f4;

  ard_ftab_cmp u_cmp (
      .read_records       (read_records_f4),
      .written_records    (wb_entry[`ARD_FE_WR0_LSB+:2*`ARD_WR_W]),
      .written            (two_ahead_wrote),
      .stored_seen        (cand_entry_f4[`ARD_FE_SEEN_LSB+:32]),
      .stored_tmo         (cand_entry_f4[`ARD_FE_TMO_LSB+:32]),
      .written_seen       (wb_entry[`ARD_FE_SEEN_LSB+:32]),
      .written_tmo        (wb_entry[`ARD_FE_TMO_LSB+:32]),
      .side               (ctx_f4[C_DIR]),
      .seq_no             (ctx_f4[C_SEQ+:32]),
      .ack_no             (ctx_f4[C_ACKNO+:32]),
      .seq_end            (ctx_f4[C_END+:32]),
      .wins               (wins_f4),
      .ack_limit          (ack_limit_f4),
      .ack_delta          (32'd0),
      .new_scale          (two_ahead_scale),
      .ahead_same_side    (rel_f4[R_SIDE1]),
      .ahead_host         (ctx_u[C_INS]),
      .ahead_scale        (one_ahead_scale),
      .ahead_end          (ctx_u[C_END+:32]),
      .ahead_wins_min1    (wins_min1_u),
      .ahead_end_limit    (end_limit_u),
      .ahead_ack_limit    (ahead_ack_limit_u),
      .now                (ctx_f4[C_NOW+:32]),
      .now_next           (now_next_f4),
      .timeout_margin     (timeout_margin_f4),
      .timeout_margin_next(timeout_margin_next_f4),
      .host_tmo           (ctx_f4[C_HTMO+:32]),
      .ahead_host_tmo     (ctx_u[C_HTMO+:32]),
      .check_1            (check_1_f4),
      .check_2            (check_2_f4),
      .check_3            (check_3_f4),
      .check_4            (check_4_f4),
      .win_grows          (win_grows_f4),
      .end_grows          (end_grows_f4),
      .maxend_grows       (maxend_grows_f4),
      .fin_acked          (fin_acked_f4),
      .ack_is_s_end       (ack_is_s_end_f4),
      .ack_is_r_end       (ack_is_r_end_f4),
      .live_reg           (live_reg_f4),
      .live_tmo           (live_tmo_f4),
      .live_host          (live_host_f4),
      .live_ahead_host    (live_ahead_host_f4),
      .tmo_ge1            (tmo_ge1_f4),
      .tmo_ge2            (tmo_ge2_f4)
  );

  // The same checks with the translated acknowledgment
  wire [1:0] check_3_xs_f4;
  wire [3:0] check_4_xs_f4;
  wire [1:0] fin_acked_xs_f4;
  wire [1:0] ack_is_r_end_xs_f4;
  wire [3:0] maxend_grows_xs_f4;
  wire [1:0] check_3_x1_f4;
  wire [3:0] check_4_x1_f4;
  wire [1:0] fin_acked_x1_f4;
  wire [1:0] ack_is_r_end_x1_f4;
  wire [3:0] maxend_grows_x1_f4;

  ard_ftab_xcmp u_xcmp (
      .read_records       (read_records_f4),
      .written_records    (wb_entry[`ARD_FE_WR0_LSB+:2*`ARD_WR_W]),
      .written            (two_ahead_wrote),
      .side               (ctx_f4[C_DIR]),
      .seq_no             (ctx_f4[C_SEQ+:32]),
      .seq_end            (ctx_f4[C_END+:32]),
      .wins               (wins_f4),
      .ack_limit          (ack_limit_f4),
      .new_scale          (two_ahead_scale),
      .ahead_same_side    (rel_f4[R_SIDE1]),
      .ahead_host         (ctx_u[C_INS]),
      .ahead_scale        (one_ahead_scale),
      .ahead_end          (ctx_u[C_END+:32]),
      .ahead_wins_min1    (wins_min1_u),
      .ahead_end_limit    (end_limit_u),
      .ahead_ack_limit    (ahead_ack_limit_u),
      .ack_stored         (ack_stored),
      .delta_read         (delta_read),
      .delta_written      (delta_written),
      .ack_ahead          (ack_one_ahead_f4),
      .delta_ahead        (new_delta_u),
      .check_3_stored     (check_3_xs_f4),
      .check_4_stored     (check_4_xs_f4),
      .fin_acked_stored   (fin_acked_xs_f4),
      .ack_is_r_end_stored(ack_is_r_end_xs_f4),
      .maxend_grows_stored(maxend_grows_xs_f4),
      .check_3_ahead      (check_3_x1_f4),
      .check_4_ahead      (check_4_x1_f4),
      .fin_acked_ahead    (fin_acked_x1_f4),
      .ack_is_r_end_ahead (ack_is_r_end_x1_f4),
      .maxend_grows_ahead (maxend_grows_x1_f4)
  );

  // Compares of a retransmitted cookie ACK, against the stored entry and against the entry
  // that a P2 one ahead creates
  wire [31:0] own_end_stored;
  wire        resend_read;
  wire        resend_written;
  wire        translate_base_f4;
  wire        translate_pending_f4;
  wire        translated_f4;
  wire        translated_ahead_f4;

  assign own_end_stored = ctx_f4[C_DIR] ?
      cand_entry_f4_fix[`ARD_FE_WR1_LSB+`ARD_WR_END_LSB+:32] :
      cand_entry_f4_fix[`ARD_FE_WR0_LSB+`ARD_WR_END_LSB+:32];

  // The time since SENT is formed a stage early from the entry as the operation three ahead
  // left it. A write two ahead either keeps SENT or sets it to its own time, which lies zero
  // or one microsecond back.
  wire resend_zero;
  wire resend_one;

  assign resend_zero = px_resend == 32'd0;
  assign resend_one = px_resend == 32'd1;
  assign resend_read = !since_sent_f4[31] && since_sent_f4 >= px_resend;
  assign resend_written = resend_zero || (rel_f4[R_LATE2] && resend_one);

  // A client's acknowledgment is translated when the entry is proxied and past
  // PROXY_SYN_SENT. A packet one ahead can move it past that state only by a P8, which
  // writes its own delta, and a host insert one ahead keeps the stored delta. Both need the
  // entry live for the operation one ahead. An entry that is not, for example one that an
  // RST two ahead removed, gives that operation a miss, after which this one either misses
  // too or finds a fresh entry that is not proxied.
  wire candidate_live_f4;

  assign candidate_live_f4 = |(key_equal_f4_fix & live_ahead_f4_fix);
  assign translate_base_f4 = candidate_live_f4 && cand_entry_f4_fix[`ARD_FE_PXY_LSB] &&
      ctx_f4[C_ACK] && cand_entry_f4_fix[`ARD_FE_ORIG_LSB] == ctx_f4[C_DIR];
  assign translate_pending_f4 =
      cand_entry_f4_fix[`ARD_FE_STATE_LSB+:`ARD_ST_W] == `ARD_ST_PROXY_SYN_SENT;
  assign translated_f4 = translate_base_f4 &&
      (!translate_pending_f4 || (rel_f4[R_CEQ1] && ctx_u[C_INS]));
  assign translated_ahead_f4 = translate_base_f4 && translate_pending_f4 && rel_f4[R_CEQ1] &&
      !ctx_u[C_INS];

  // Add 32 bits as a prefix network. The limits arrive with a fan-out of some 25, and the
  // carry-select halves left a 16-bit ripple chain behind them.
  function [31:0] sum_prefix;
    input [31:0] a;
    input [31:0] b;
    // verilator lint_off UNUSEDSIGNAL
    reg [63:0] total;
    // verilator lint_on UNUSEDSIGNAL
    begin
      total = prefix_add({32'd0, a}, {32'd0, b});
      sum_prefix = total[31:0];
    end
  endfunction

  // Add the deltas to the limits at every scale and with every stored delta, so that the
  // scale and the write two ahead pick finished sums
  wire [31:0] limit_read_stored_scale;
  wire [31:0] limit_read_new_scale;
  wire [31:0] limit_read_ahead_scale;
  wire [31:0] limit_written_stored_scale;
  wire [31:0] limit_written_new_scale;
  wire [31:0] limit_written_ahead_scale;
  wire [31:0] limit_one_ahead_stored_scale;
  wire [31:0] limit_one_ahead_new_scale;
  wire [31:0] limit_one_ahead_ahead_scale;
  wire [31:0] limit_xs_low;
  wire [31:0] limit_xs_high;
  wire [31:0] limit_x1_low;

  assign limit_read_stored_scale = sum_prefix(ack_limit_f4[0+:32], delta_read);
  assign limit_read_new_scale = sum_prefix(ack_limit_f4[32+:32], delta_read);
  assign limit_read_ahead_scale = sum_prefix(ack_limit_f4[64+:32], delta_read);
  assign limit_written_stored_scale = sum_prefix(ack_limit_f4[0+:32], delta_written);
  assign limit_written_new_scale = sum_prefix(ack_limit_f4[32+:32], delta_written);
  assign limit_written_ahead_scale = sum_prefix(ack_limit_f4[64+:32], delta_written);
  assign limit_one_ahead_stored_scale = sum_prefix(ack_limit_f4[0+:32], new_delta_u);
  assign limit_one_ahead_new_scale = sum_prefix(ack_limit_f4[32+:32], new_delta_u);
  assign limit_one_ahead_ahead_scale = sum_prefix(ack_limit_f4[64+:32], new_delta_u);

  // Pick the sums as masks, so that synthesis does not share one adder behind the late selects
  assign limit_xs_low =
      (limit_read_stored_scale & {32{!two_ahead_wrote && !two_ahead_scale}}) |
      (limit_read_new_scale & {32{!two_ahead_wrote && two_ahead_scale}}) |
      (limit_written_stored_scale & {32{two_ahead_wrote && !two_ahead_scale}}) |
      (limit_written_new_scale & {32{two_ahead_wrote && two_ahead_scale}});
  assign limit_xs_high = (limit_read_ahead_scale & {32{!two_ahead_wrote}}) |
      (limit_written_ahead_scale & {32{two_ahead_wrote}});
  assign limit_x1_low = (limit_one_ahead_stored_scale & {32{!two_ahead_scale}}) |
      (limit_one_ahead_new_scale & {32{two_ahead_scale}});

  // Limit at the scale one ahead against the MAXEND that a P2 one ahead writes, its SEQ
  wire [31:0] p2_limit_difference;
  wire        p2_limit_grows;

  assign p2_limit_difference = ack_limit_f4[64+:32] - ctx_u[C_SEQ+:32];
  assign p2_limit_grows = !p2_limit_difference[31] && p2_limit_difference != 32'd0;

  // Live counts of each table and the neighbours the write ahead may need
  reg [4*CNT_W-1:0] count_f4;
  reg [4*CNT_W-1:0] count_up_f4;
  reg [4*CNT_W-1:0] count_down_f4;
  reg [CNT_W-1:0] table_count;

  integer way;

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      table_count = {CNT_W{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        table_count = table_count + {{(CNT_W - 1) {1'b0}}, live_f4_fix[table_index*WAYS+way]};
      end
      count_f4[table_index*CNT_W+:CNT_W] = table_count;
      count_up_f4[table_index*CNT_W+:CNT_W] = table_count + {{(CNT_W - 1) {1'b0}}, 1'b1};
      count_down_f4[table_index*CNT_W+:CNT_W] = table_count - {{(CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Generation the scanner one ahead would leave on the candidate
  wire [`ARD_GEN_W-1:0] ahead_gen;
  wire [`ARD_GEN_W-1:0] cand_gen_scanned_f4;

  assign ahead_gen = ctx_u[C_GEN+:`ARD_GEN_W];
  assign cand_gen_scanned_f4 = cand_entry_f4_fix[`ARD_FE_GEN_LSB+:`ARD_GEN_W] != ahead_gen ?
      ahead_gen - {{(`ARD_GEN_W - 1) {1'b0}}, 1'b1} :
      cand_entry_f4_fix[`ARD_FE_GEN_LSB+:`ARD_GEN_W];

  always @(posedge aclk) begin
    images_u <= images_f4_fwd;
    key_equal_u <= key_equal_f4_fix;
    live_u <= live_f4_fix;
    cand_u <= key_equal_f4_fix & live_ahead_f4_fix;
    cand_entry_u <= cand_entry_f4_fix;
    cand_gen_scanned_u <= cand_gen_scanned_f4;
    ahead_fmark_u <= ctx_u[C_FMARK];
    count_u <= count_f4;
    count_up_u <= count_up_f4;
    count_down_u <= count_down_f4;
    check_1_u <= check_1_f4;
    check_2_u <= check_2_f4;
    check_3_u <= check_3_f4;
    check_4_u <= check_4_f4;
    win_grows_u <= win_grows_f4;
    end_grows_u <= end_grows_f4;
    maxend_grows_u <= maxend_grows_f4;
    fin_acked_u <= fin_acked_f4;
    ack_is_s_end_u <= ack_is_s_end_f4;
    ack_is_r_end_u <= ack_is_r_end_f4;
    live_reg_u <= live_reg_f4;
    live_tmo_u <= live_tmo_f4;
    tmo_ge1_u <= tmo_ge1_f4;
    tmo_ge2_u <= tmo_ge2_f4;
    wins_u <= wins_f4_sel;
    wins_min1_u <= wins_min1_f4_sel;
    end_limit_u <= end_limit_f4_sel;
    ack_limit_u <= ack_limit_f4_sel;
    new_delta_u <= new_delta_fix_f4;
    new_delta_one_u <= sum_split(ctx_f4[C_SEQ+:32], ~ctx_u[C_COOKIE+:32], 1'b1);
    check_3_xs_u <= check_3_xs_f4;
    check_4_xs_u <= check_4_xs_f4;
    fin_acked_xs_u <= fin_acked_xs_f4;
    ack_is_r_end_xs_u <= ack_is_r_end_xs_f4;
    maxend_grows_xs_u <= maxend_grows_xs_f4;
    ack_limit_xs_u <= {limit_xs_high, limit_xs_low};
    check_3_x1_u <= check_3_x1_f4;
    check_4_x1_u <= check_4_x1_f4;
    fin_acked_x1_u <= fin_acked_x1_f4;
    ack_is_r_end_x1_u <= ack_is_r_end_x1_f4;
    maxend_grows_x1_u <= maxend_grows_x1_f4;
    ack_limit_x1_u <= {limit_one_ahead_ahead_scale, limit_x1_low};
    seq_c_end_u <= {ctx_f4[C_SEQ+:32] == ctx_u[C_SEQ+:32], ctx_f4[C_SEQ+:32] == own_end_stored};
    cookie_delta_u <= {
      ctx_f4[C_COOKIE+:32] == ctx_u[C_COOKIE+:32], ctx_f4[C_COOKIE+:32] == delta_stored
    };
    resend_due_u <= (two_ahead_wrote && wb_sent) ? resend_written : resend_read;
    resend_zero_u <= resend_zero;
    resend_one_u <= resend_one;
    live_host_u <= live_host_f4;
    if (translated_ahead_f4) begin
      ahead_ack_limit_u <= {limit_one_ahead_ahead_scale, limit_x1_low};
    end else if (translated_f4) begin
      ahead_ack_limit_u <= {limit_xs_high, limit_xs_low};
    end else begin
      ahead_ack_limit_u <= ack_limit_f4_sel;
    end
    p2_ack_is_r_end_u <= ctx_f4[C_ACKNO+:32] == ctx_u[C_SEQ+:32];
    p2_maxend_grows_u <= p2_limit_grows;
    live_ahead_host_u <= live_ahead_host_f4;
  end
endmodule
