// Flow table forwarding and candidate selection

`include "ard_defs.vh"

module ard_ftab_fwd #(
    parameter WAYS       = `ARD_FT_WAYS,
    parameter CNT_W      = 4,
    parameter CONTEXT_W  = 375,
    parameter RELATION_W = 34,
    parameter CHECK_W    = 24613
) (
    input wire aclk,

    // Buckets read from the RAMs
    input wire [4*WAYS*`ARD_FE_W-1:0] ram_rd_data,

    // Context, key and relations of each stage
    // verilator lint_off UNUSEDSIGNAL
    input wire [           CONTEXT_W-1:0] ctx_f1,
    input wire [           CONTEXT_W-1:0] ctx_f2,
    input wire [           CONTEXT_W-1:0] ctx_f3,
    input wire [           CONTEXT_W-1:0] ctx_f4,
    input wire [           CONTEXT_W-1:0] ctx_u,
    input wire [          RELATION_W-1:0] rel_f1,
    input wire [          RELATION_W-1:0] rel_f2,
    input wire [          RELATION_W-1:0] rel_f3,
    input wire [          RELATION_W-1:0] rel_f4,
    input wire [          RELATION_W-1:0] rel_u,
    // verilator lint_on UNUSEDSIGNAL
    input wire [        `ARD_CANON_W-1:0] canon_f2,
    // Value the timeout registers take at the next edge
    input wire [32*`ARD_NUM_TIMEOUTS-1:0] timeouts_next,
    input wire [                    31:0] px_resend,

    // Writes of the write-back stage and the one before
    input wire [                 3:0] wb_wen,
    input wire [4*WAYS*`ARD_FE_W-1:0] wb_image,
    input wire [          4*WAYS-1:0] wb_valid,
    input wire [          4*WAYS-1:0] wb_way,
    input wire                        wb_scan,
    input wire                        wb_new_key,
    input wire [                 1:0] wb_live_at,
    // Flush tests of the write-back entry against stages f2, f3 and f4
    input wire [  `ARD_FT_BEHIND-2:0] wb_flushed,
    input wire [       `ARD_FE_W-1:0] wb_entry,
    input wire                        wb_updated,
    input wire                        wb_created,
    input wire                        wb_host,
    input wire [                 1:0] wb_wr_scale,
    input wire                        wb_keep,
    input wire                        wb_estab,
    input wire                        wb_sent,
    input wire [                 3:0] wb2_wen,
    input wire [4*WAYS*`ARD_FE_W-1:0] wb2_image,

    // Check results for the update stage
    output wire [CHECK_W-1:0] check_u
);

  `include "ard_ftab_fields.vh"

  localparam FE_W = `ARD_FE_W;
  localparam BK_W = WAYS * FE_W;
  localparam IMG_W = 4 * BK_W;
  localparam SLOTS = 4 * WAYS;
  localparam NT = `ARD_NUM_TIMEOUTS;
  localparam RULE_W = `ARD_RULE_W;

  integer table_index;
  integer slot;

  // Take the two writes the read missed. A write leaves one cycle after the update stage
  // and the RAM returns old data on a same-cycle write, so two are still in flight here.
  reg [IMG_W-1:0] images_f1;
  reg [IMG_W-1:0] images_f2;

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      if (wb_wen[table_index] && rel_f1[R_IDX5+table_index]) begin
        images_f1[table_index*BK_W+:BK_W] = wb_image[table_index*BK_W+:BK_W];
      end else if (wb2_wen[table_index] && rel_f1[R_IDX6+table_index]) begin
        images_f1[table_index*BK_W+:BK_W] = wb2_image[table_index*BK_W+:BK_W];
      end else begin
        images_f1[table_index*BK_W+:BK_W] = ram_rd_data[table_index*BK_W+:BK_W];
      end
    end
  end

  // Age a way as now + ~seen + carry, giving {age_ahead, age}. The carry in takes the one
  // microsecond off, so no decrement sits before the subtraction. Each byte is added for
  // both carries and the carries ripple through the byte selects only, because the RAM data
  // arrive late through the row select of the macro tiles.
  function [63:0] way_ages;
    input [31:0] now;
    input [31:0] seen;
    input ahead_carry;
    reg [8:0] byte_sum[0:3];
    reg [8:0] byte_sum_carry[0:3];
    reg carry;
    reg carry_ahead;
    integer byte_index;
    begin
      carry = 1'b1;
      carry_ahead = ahead_carry;
      way_ages = 64'd0;
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        byte_sum[byte_index] = {1'b0, now[8*byte_index+:8]} + {1'b0, ~seen[8*byte_index+:8]};
        byte_sum_carry[byte_index] =
            {1'b0, now[8*byte_index+:8]} + {1'b0, ~seen[8*byte_index+:8]} + 9'd1;
        way_ages[8*byte_index+:8] =
            carry ? byte_sum_carry[byte_index][7:0] : byte_sum[byte_index][7:0];
        way_ages[32+8*byte_index+:8] =
            carry_ahead ? byte_sum_carry[byte_index][7:0] : byte_sum[byte_index][7:0];
        carry = carry ? byte_sum_carry[byte_index][8] : byte_sum[byte_index][8];
        carry_ahead = carry_ahead ? byte_sum_carry[byte_index][8] : byte_sum[byte_index][8];
      end
    end
  endfunction

  // Age every way from the RAM and from both write-back images, then pick the source that
  // images_f1 takes
  reg     [SLOTS*32-1:0] age_f1;
  reg     [SLOTS*32-1:0] age_ahead_f1;
  reg     [SLOTS*32-1:0] age_f2;
  reg     [SLOTS*32-1:0] age_ahead_f2;
  reg     [        63:0] ages_ram;
  reg     [        63:0] ages_wb;
  reg     [        63:0] ages_wb2;
  reg                    take_wb_f1;
  reg                    take_wb2_f1;
  integer                way_index;

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      take_wb_f1  = wb_wen[table_index] && rel_f1[R_IDX5+table_index];
      take_wb2_f1 = wb2_wen[table_index] && rel_f1[R_IDX6+table_index];
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
        slot = table_index * WAYS + way_index;
        ages_ram = way_ages(ctx_f1[C_NOW+:32], ram_rd_data[slot*FE_W+`ARD_FE_SEEN_LSB+:32],
                            !rel_f1[R_LATE1]);
        ages_wb =
            way_ages(ctx_f1[C_NOW+:32], wb_image[slot*FE_W+`ARD_FE_SEEN_LSB+:32], !rel_f1[R_LATE1]);
        ages_wb2 = way_ages(ctx_f1[C_NOW+:32], wb2_image[slot*FE_W+`ARD_FE_SEEN_LSB+:32],
                            !rel_f1[R_LATE1]);
        if (take_wb_f1) begin
          {age_ahead_f1[slot*32+:32], age_f1[slot*32+:32]} = ages_wb;
        end else if (take_wb2_f1) begin
          {age_ahead_f1[slot*32+:32], age_f1[slot*32+:32]} = ages_wb2;
        end else begin
          {age_ahead_f1[slot*32+:32], age_f1[slot*32+:32]} = ages_ram;
        end
      end
    end
  end

  always @(posedge aclk) begin
    images_f2    <= images_f1;
    age_f2       <= age_f1;
    age_ahead_f2 <= age_ahead_f1;
  end

  // Flag every way, then correct the flags for the write four ahead
  reg  [IMG_W-1:0] images_f2_fwd;
  reg  [IMG_W-1:0] images_f3;
  wire [SLOTS-1:0] key_equal_f2;
  wire [SLOTS-1:0] live_f2;
  wire [SLOTS-1:0] live_ahead_f2;
  wire [SLOTS-1:0] key_equal_f2_fix;
  wire [SLOTS-1:0] live_f2_fix;
  wire [SLOTS-1:0] live_ahead_f2_fix;
  reg  [SLOTS-1:0] key_equal_f3;
  reg  [SLOTS-1:0] live_f3;
  reg  [SLOTS-1:0] live_ahead_f3;

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      if (wb_wen[table_index] && rel_f2[R_IDX4+table_index]) begin
        images_f2_fwd[table_index*BK_W+:BK_W] = wb_image[table_index*BK_W+:BK_W];
      end else begin
        images_f2_fwd[table_index*BK_W+:BK_W] = images_f2[table_index*BK_W+:BK_W];
      end
    end
  end

  ard_ftab_look #(
      .WAYS(WAYS)
  ) u_look (
      .images    (images_f2),
      .canon     (canon_f2),
      .age       (age_f2),
      .age_ahead (age_ahead_f2),
      .frule     (ctx_f2[C_FRULE+:RULE_W]),
      .fmark     (ctx_f2[C_FMARK]),
      .key_equal (key_equal_f2),
      .live      (live_f2),
      .live_ahead(live_ahead_f2)
  );

  ard_ftab_fix #(
      .WAYS(WAYS)
  ) u_fix_f2 (
      .key_equal_in  (key_equal_f2),
      .live_in       (live_f2),
      .live_ahead_in (live_ahead_f2),
      .same_bucket   (wb_wen & rel_f2[R_IDX4+:4]),
      .wr_way        (wb_way),
      .wr_scan       (wb_scan),
      .wr_new_key    (wb_new_key),
      .wr_live_at    (wb_live_at),
      .wr_flushed    (wb_flushed[0]),
      .wr_valid      (wb_valid),
      .key_same      (rel_f2[R_CEQ4]),
      .late          (rel_f2[R_LATE4]),
      .late_ahead    (rel_f2[R_LATE4] && !rel_f2[R_LATE1]),
      .key_equal_out (key_equal_f2_fix),
      .live_out      (live_f2_fix),
      .live_ahead_out(live_ahead_f2_fix)
  );

  always @(posedge aclk) begin
    images_f3     <= images_f2_fwd;
    key_equal_f3  <= key_equal_f2_fix;
    live_f3       <= live_f2_fix;
    live_ahead_f3 <= live_ahead_f2_fix;
  end

  // Take the write three ahead and find the candidate entry
  reg  [IMG_W-1:0] images_f3_fwd;
  wire [SLOTS-1:0] key_equal_f3_fix;
  wire [SLOTS-1:0] live_f3_fix;
  wire [SLOTS-1:0] live_ahead_f3_fix;
  wire [SLOTS-1:0] cand_f3;
  wire [ FE_W-1:0] cand_entry_f3;
  wire [ 3*32-1:0] wins_f3;
  wire [ 3*32-1:0] wins_min1_f3;
  wire [ 3*32-1:0] end_limit_f3;
  wire [ 3*32-1:0] ack_limit_f3;
  wire [      3:0] scale_two_ahead;
  wire [      3:0] scale_one_ahead;

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      if (wb_wen[table_index] && rel_f3[R_IDX3+table_index]) begin
        images_f3_fwd[table_index*BK_W+:BK_W] = wb_image[table_index*BK_W+:BK_W];
      end else begin
        images_f3_fwd[table_index*BK_W+:BK_W] = images_f3[table_index*BK_W+:BK_W];
      end
    end
  end

  ard_ftab_fix #(
      .WAYS(WAYS)
  ) u_fix_f3 (
      .key_equal_in  (key_equal_f3),
      .live_in       (live_f3),
      .live_ahead_in (live_ahead_f3),
      .same_bucket   (wb_wen & rel_f3[R_IDX3+:4]),
      .wr_way        (wb_way),
      .wr_scan       (wb_scan),
      .wr_new_key    (wb_new_key),
      .wr_live_at    (wb_live_at),
      .wr_flushed    (wb_flushed[1]),
      .wr_valid      (wb_valid),
      .key_same      (rel_f3[R_CEQ3]),
      .late          (rel_f3[R_LATE3]),
      .late_ahead    (rel_f3[R_LATE3] && !rel_f3[R_LATE1]),
      .key_equal_out (key_equal_f3_fix),
      .live_out      (live_f3_fix),
      .live_ahead_out(live_ahead_f3_fix)
  );

  // Scales that the operations two and one ahead would leave on this side
  assign scale_two_ahead = ctx_u[C_INS] ? 4'd14 : (rel_f3[R_SIDE2] ? ctx_u[C_SC+:4] : 4'd0);
  assign scale_one_ahead = ctx_f4[C_INS] ? 4'd14 : (rel_f3[R_SIDE1] ? ctx_f4[C_SC+:4] : 4'd0);

  // Flag a zero window a stage early, so that no compare sits before the window sums
  reg win_zero_f2;

  always @(posedge aclk) begin
    win_zero_f2 <= ctx_f1[C_WIN+:16] == 16'd0;
  end

  ard_ftab_cand #(
      .WAYS(WAYS)
  ) u_cand (
      .aclk           (aclk),
      .images         (images_f3_fwd),
      .key_equal      (key_equal_f3_fix),
      .live_ahead     (live_ahead_f3_fix),
      .side           (ctx_f3[C_DIR]),
      .syn            (ctx_f3[C_SYN]),
      .win            (ctx_f2[C_WIN+:16]),
      .win_zero       (win_zero_f2),
      .seq_end        (ctx_f2[C_END+:32]),
      .ack_no         (ctx_f2[C_ACKNO+:32]),
      .scale_two_ahead(scale_two_ahead),
      .scale_one_ahead(scale_one_ahead),
      .cand           (cand_f3),
      .cand_entry     (cand_entry_f3),
      .wins           (wins_f3),
      .wins_min1      (wins_min1_f3),
      .end_limit      (end_limit_f3),
      .ack_limit      (ack_limit_f3)
  );

  // Subtract the time and the next microsecond from every timeout register in two 17-bit
  // halves. The upper half is formed for both borrows and picked by the lower one, which
  // keeps the carry chains short where the time fans out to every register.
  reg     [34*NT-1:0] timeout_margin_f3;
  reg     [34*NT-1:0] timeout_margin_next_f3;
  reg     [     31:0] timeout;
  reg                 now_last_f3;
  reg     [     17:0] low_margin;
  reg     [     17:0] low_margin_next;
  reg     [     16:0] high_margin;
  reg     [     16:0] high_margin_borrow;
  integer             state_index;

  always @* begin
    for (state_index = 0; state_index < NT; state_index = state_index + 1) begin
      timeout = timeouts_next[32*state_index+:32];
      low_margin = {1'b0, timeout[16:0]} - {1'b0, ctx_f3[C_NOW+:17]};
      low_margin_next = {1'b0, timeout[16:0]} + {1'b0, ~ctx_f3[C_NOW+:17]};
      high_margin = {2'b00, timeout[31:17]} - {2'b00, ctx_f3[C_NOW+17+:15]};
      high_margin_borrow = {2'b00, timeout[31:17]} + {2'b11, ~ctx_f3[C_NOW+17+:15]};
      timeout_margin_f3[34*state_index+:34] = {
        low_margin[17] ? high_margin_borrow : high_margin, low_margin[16:0]
      };
      timeout_margin_next_f3[34*state_index+:34] = {
        low_margin_next[17] ? high_margin : high_margin_borrow, low_margin_next[16:0]
      };

      // Take the next microsecond as zero when the time wraps, as its compare does, or a
      // stamp of the last microsecond would read as expired one microsecond later
      if (now_last_f3) begin
        timeout_margin_next_f3[34*state_index+:34] = {2'b00, timeout};
      end
    end
  end

  always @(posedge aclk) begin
    now_last_f3 <= &ctx_f2[C_NOW+:32];
  end

  // Take the candidate's DELTA and SENT from the registered buckets and flags, or from the
  // entry that the operation three ahead wrote for this key. The write-back merge and the
  // candidate select reach the candidate entry too late for the adds behind it. The flags
  // before the write three ahead differ only at a way that it wrote, and a way that held
  // this key live can only have been rewritten for this key or removed.
  reg     [     31:0] cand_delta_read_f3;
  reg     [     31:0] cand_sent_read_f3;
  wire                three_ahead_wrote;
  wire    [     31:0] cand_delta_f3;
  wire    [     31:0] cand_sent_f3;
  wire    [SLOTS-1:0] cand_read_f3;
  integer             cand_slot;

  assign cand_read_f3 = key_equal_f3 & live_ahead_f3;

  always @* begin
    cand_delta_read_f3 = 32'd0;
    cand_sent_read_f3  = 32'd0;
    for (cand_slot = 0; cand_slot < SLOTS; cand_slot = cand_slot + 1) begin
      cand_delta_read_f3 = cand_delta_read_f3 |
          ({32{cand_read_f3[cand_slot]}} & images_f3[cand_slot*FE_W+`ARD_FE_DELTA_LSB+:32]);
      cand_sent_read_f3 = cand_sent_read_f3 |
          ({32{cand_read_f3[cand_slot]}} & images_f3[cand_slot*FE_W+`ARD_FE_SENT_LSB+:32]);
    end
  end

  assign three_ahead_wrote = rel_f3[R_CEQ3] && (wb_updated || wb_created || wb_host);
  assign cand_delta_f3 = three_ahead_wrote ? wb_entry[`ARD_FE_DELTA_LSB+:32] : cand_delta_read_f3;
  assign cand_sent_f3 = three_ahead_wrote ? wb_entry[`ARD_FE_SENT_LSB+:32] : cand_sent_read_f3;

  // Check stage f4 with the write two ahead
  ard_ftab_precheck #(
      .WAYS      (WAYS),
      .CNT_W     (CNT_W),
      .CONTEXT_W (CONTEXT_W),
      .RELATION_W(RELATION_W),
      .CHECK_W   (CHECK_W)
  ) u_precheck (
      .aclk                  (aclk),
      .ctx_f3                (ctx_f3),
      .ctx_f4                (ctx_f4),
      .ctx_u                 (ctx_u),
      .rel_f4                (rel_f4),
      .rel_u                 (rel_u),
      .px_resend             (px_resend),
      .images_f3             (images_f3_fwd),
      .key_equal_f3          (key_equal_f3_fix),
      .live_f3               (live_f3_fix),
      .live_ahead_f3         (live_ahead_f3_fix),
      .cand_f3               (cand_f3),
      .cand_entry_f3         (cand_entry_f3),
      .wins_f3               (wins_f3),
      .wins_min1_f3          (wins_min1_f3),
      .end_limit_f3          (end_limit_f3),
      .ack_limit_f3          (ack_limit_f3),
      .timeout_margin_f3     (timeout_margin_f3),
      .timeout_margin_next_f3(timeout_margin_next_f3),
      .cand_delta_f3         (cand_delta_f3),
      .cand_sent_f3          (cand_sent_f3),
      .wb_wen                (wb_wen),
      .wb_image              (wb_image),
      .wb_valid              (wb_valid),
      .wb_way                (wb_way),
      .wb_scan               (wb_scan),
      .wb_new_key            (wb_new_key),
      .wb_live_at            (wb_live_at),
      .wb_flushed            (wb_flushed[2]),
      .wb_entry              (wb_entry),
      .wb_updated            (wb_updated),
      .wb_created            (wb_created),
      .wb_host               (wb_host),
      .wb_wr_scale           (wb_wr_scale),
      .wb_keep               (wb_keep),
      .wb_estab              (wb_estab),
      .wb_sent               (wb_sent),
      .check_u               (check_u)
  );
endmodule
