// Window and age compares ahead of the update loop

`include "ard_defs.vh"

module ard_ftab_cmp (
    // Window records as read, ordered {other side, own side}, and as the operation two ahead
    // wrote them, ordered {side 1, side 0}, with the times of both
    input wire [2*`ARD_WR_W-1:0] read_records,
    input wire [2*`ARD_WR_W-1:0] written_records,
    input wire                   written,
    input wire [           31:0] stored_seen,
    input wire [           31:0] stored_tmo,
    input wire [           31:0] written_seen,
    input wire [           31:0] written_tmo,

    // Own packet, sent from side 1 when side is set, and its window values for the stored
    // scale, the scale two ahead and the scale one ahead
    input wire        side,
    input wire [31:0] seq_no,
    input wire [31:0] ack_no,
    input wire [31:0] seq_end,
    input wire [95:0] wins,
    input wire [95:0] ack_limit,
    input wire [31:0] ack_delta,
    input wire        new_scale,

    // Values the operation one ahead may write, for its stored scale and the new one
    input wire        ahead_same_side,
    input wire        ahead_host,
    input wire        ahead_scale,
    input wire [31:0] ahead_end,
    input wire [63:0] ahead_wins_min1,
    input wire [63:0] ahead_end_limit,
    input wire [63:0] ahead_ack_limit,

    // Time of this operation, and the register timeouts less it and less the next microsecond
    input wire [                    31:0] now,
    input wire [                    31:0] now_next,
    input wire [34*`ARD_NUM_TIMEOUTS-1:0] timeout_margin,
    input wire [34*`ARD_NUM_TIMEOUTS-1:0] timeout_margin_next,
    input wire [                    31:0] host_tmo,
    input wire [                    31:0] ahead_host_tmo,

    // Versions by source, 0 stored and 1 written ahead, pairs indexed {first, second}
    output wire [1:0] check_1,
    output wire [3:0] check_2,
    output wire [1:0] check_3,
    output wire [3:0] check_4,
    output wire [3:0] win_grows,
    output wire [1:0] end_grows,
    output wire [3:0] maxend_grows,
    output wire [1:0] fin_acked,
    output wire [1:0] ack_is_s_end,
    output wire [1:0] ack_is_r_end,

    // Liveness of the stored entry one and two microseconds on
    output reg  [2*`ARD_NUM_TIMEOUTS-1:0] live_reg,
    output reg  [                    1:0] live_tmo,
    output reg  [                    1:0] live_host,
    output reg  [                    1:0] live_ahead_host,
    output wire                           tmo_ge1,
    output wire                           tmo_ge2
);

  localparam NT = `ARD_NUM_TIMEOUTS;
  localparam WR_W = `ARD_WR_W;
  localparam [31:0] MAXWIN_DEFAULT = 32'd66000;

  // Entry field versions. The stored entry is the one read, or the one written two ahead
  // with side 0 or side 1 as its own. The operation one ahead writes a packet's values from
  // this side or the other, with its stored or its new scale, or a host's zeros.
  localparam V_READ = 0;
  localparam V_WRITTEN_0 = 1;
  localparam V_WRITTEN_1 = 2;
  localparam V_SAME = 3;
  localparam V_SAME_NEW_SCALE = 4;
  localparam V_OTHER = 5;
  localparam V_OTHER_NEW_SCALE = 6;
  localparam V_HOST = 7;
  localparam STORED_VERSIONS = 3;
  localparam VERSIONS = 8;

  // Name the records
  // verilator lint_off UNUSEDSIGNAL
  wire [WR_W-1:0] read_own;
  wire [WR_W-1:0] read_other;
  wire [WR_W-1:0] written_0;
  wire [WR_W-1:0] written_1;
  // verilator lint_on UNUSEDSIGNAL

  assign read_own   = read_records[0+:WR_W];
  assign read_other = read_records[WR_W+:WR_W];
  assign written_0  = written_records[0+:WR_W];
  assign written_1  = written_records[WR_W+:WR_W];

  // Compare every version, so that the side, the write two ahead and the relation to the
  // operation one ahead only pick a result. Each version is a flat slice and the compares
  // are continuous assignments, because a function called from more than one process gives
  // some front ends several drivers of its variables.
  wire [32*VERSIONS-1:0] end_s_of;
  wire [32*VERSIONS-1:0] maxend_s_of;
  wire [32*VERSIONS-1:0] maxwin_s_of;
  wire [32*VERSIONS-1:0] end_r_of;
  wire [32*VERSIONS-1:0] maxend_r_of;
  wire [32*VERSIONS-1:0] maxwin_r_of;
  wire [32*VERSIONS-1:0] finend_r_of;

  // Fill the versions of this side S, host first
  assign end_s_of = {
    32'd0,
    64'd0,
    {2{ahead_end}},
    written_1[`ARD_WR_END_LSB+:32],
    written_0[`ARD_WR_END_LSB+:32],
    read_own[`ARD_WR_END_LSB+:32]
  };
  assign maxend_s_of = {
    32'd0,
    ahead_ack_limit,
    ahead_end_limit,
    written_1[`ARD_WR_MAXEND_LSB+:32],
    written_0[`ARD_WR_MAXEND_LSB+:32],
    read_own[`ARD_WR_MAXEND_LSB+:32]
  };
  assign maxwin_s_of = {
    32'd0,
    64'd0,
    ahead_wins_min1,
    written_1[`ARD_WR_MAXWIN_LSB+:32],
    written_0[`ARD_WR_MAXWIN_LSB+:32],
    read_own[`ARD_WR_MAXWIN_LSB+:32]
  };

  // Fill the versions of the other side R
  assign end_r_of = {
    32'd0,
    {2{ahead_end}},
    64'd0,
    written_0[`ARD_WR_END_LSB+:32],
    written_1[`ARD_WR_END_LSB+:32],
    read_other[`ARD_WR_END_LSB+:32]
  };
  assign maxend_r_of = {
    32'd0,
    ahead_end_limit,
    ahead_ack_limit,
    written_0[`ARD_WR_MAXEND_LSB+:32],
    written_1[`ARD_WR_MAXEND_LSB+:32],
    read_other[`ARD_WR_MAXEND_LSB+:32]
  };
  assign maxwin_r_of = {
    32'd0,
    ahead_wins_min1,
    64'd0,
    written_0[`ARD_WR_MAXWIN_LSB+:32],
    written_1[`ARD_WR_MAXWIN_LSB+:32],
    read_other[`ARD_WR_MAXWIN_LSB+:32]
  };
  assign finend_r_of = {
    32'd0,
    {2{ahead_end}},
    64'd0,
    written_0[`ARD_WR_FINEND_LSB+:32],
    written_1[`ARD_WR_FINEND_LSB+:32],
    read_other[`ARD_WR_FINEND_LSB+:32]
  };

  // Pick the stored version and the version the operation one ahead writes
  wire [VERSIONS-1:0] stored_version;
  wire [VERSIONS-1:0] ahead_version;

  assign stored_version[V_READ] = !written;
  assign stored_version[V_WRITTEN_0] = written && !side;
  assign stored_version[V_WRITTEN_1] = written && side;
  assign stored_version[VERSIONS-1:STORED_VERSIONS] = {(VERSIONS - STORED_VERSIONS) {1'b0}};

  assign ahead_version[STORED_VERSIONS-1:0] = {STORED_VERSIONS{1'b0}};
  assign ahead_version[V_SAME] = !ahead_host && ahead_same_side && !ahead_scale;
  assign ahead_version[V_SAME_NEW_SCALE] = !ahead_host && ahead_same_side && ahead_scale;
  assign ahead_version[V_OTHER] = !ahead_host && !ahead_same_side && !ahead_scale;
  assign ahead_version[V_OTHER_NEW_SCALE] = !ahead_host && !ahead_same_side && ahead_scale;
  assign ahead_version[V_HOST] = ahead_host;

  // Take a as earlier than b in signed 32-bit order
  function earlier;
    input [31:0] a;
    input [31:0] b;
    // verilator lint_off UNUSEDSIGNAL
    reg [31:0] difference;
    // verilator lint_on UNUSEDSIGNAL
    begin
      difference = a - b;
      earlier = difference[31];
    end
  endfunction

  function grows;
    input [31:0] limit;
    input [31:0] stored;
    begin
      grows = !earlier(limit, stored) && limit != stored;
    end
  endfunction

  // Take the sign of a + b - c in carry-save form. The carry into the top bit is reduced
  // as a binary tree of generate and propagate pairs, because synthesis builds the plain
  // sum as a ripple chain of about 1.3 ns.
  function sum_negative;
    input [31:0] a;
    input [31:0] b;
    input [31:0] c;
    reg [31:0] sum;
    reg [31:0] carry;
    reg [31:0] group_generate;
    reg [31:0] group_propagate;
    integer width;
    integer index;
    begin
      sum = a ^ b ^ ~c;
      carry = {(a[30:0] & b[30:0]) | (a[30:0] & ~c[30:0]) | (b[30:0] & ~c[30:0]), 1'b1};

      // Pair bits 0 to 30, with a propagating pad on top
      group_generate = {1'b0, sum[30:0] & carry[30:0]};
      group_propagate = {1'b1, sum[30:0] ^ carry[30:0]};
      for (width = 32; width > 1; width = width / 2) begin
        for (index = 0; index < width / 2; index = index + 1) begin
          group_generate[index] = group_generate[2*index+1] |
              (group_propagate[2*index+1] & group_generate[2*index]);
          group_propagate[index] = group_propagate[2*index+1] & group_propagate[2*index];
        end
      end

      sum_negative = sum[31] ^ carry[31] ^ group_generate[0];
    end
  endfunction

  // Take a + b as equal to c without a carry chain. Each bit needs the carry a ^ b ^ c into
  // it, and the sum is equal when every bit gives out the carry that the next one needs.
  function sum_equal;
    input [31:0] a;
    input [31:0] b;
    input [31:0] c;
    reg [31:0] carry_in;
    // verilator lint_off UNUSEDSIGNAL
    reg [31:0] carry_out;
    // verilator lint_on UNUSEDSIGNAL
    begin
      carry_in  = a ^ b ^ c;
      carry_out = (a & b) | ((a ^ b) & ~c);
      sum_equal = carry_in == {carry_out[30:0], 1'b0};
    end
  endfunction

  // Take a + b as later than c. Only the sign takes the carry chain, because a zero test
  // behind it made synthesis keep the whole sum as a ripple chain.
  function grows_sum;
    input [31:0] a;
    input [31:0] b;
    input [31:0] c;
    begin
      grows_sum = !sum_negative(a, b, c) && !sum_equal(a, b, c);
    end
  endfunction

  function [31:0] maxwin_or_default;
    input [31:0] maxwin;
    begin
      maxwin_or_default = maxwin != 32'd0 ? maxwin : MAXWIN_DEFAULT;
    end
  endfunction

  // Check every version of one field. The own window and limit are taken at the stored
  // scale, at the scale two ahead and at the scale one ahead.
  wire [VERSIONS-1:0] check_1_of;
  wire [VERSIONS-1:0] check_3_of;
  wire [VERSIONS-1:0] end_grows_of;
  wire [VERSIONS-1:0] fin_acked_of;
  wire [VERSIONS-1:0] ack_is_s_end_of;
  wire [VERSIONS-1:0] ack_is_r_end_of;
  wire [VERSIONS-1:0] win_grows_own;
  wire [VERSIONS-1:0] win_grows_own_new;
  wire [VERSIONS-1:0] win_grows_ahead;
  wire [VERSIONS-1:0] maxend_grows_own;
  wire [VERSIONS-1:0] maxend_grows_own_new;
  wire [VERSIONS-1:0] maxend_grows_ahead;

  genvar first;
  genvar second;

  generate
    for (first = 0; first < VERSIONS; first = first + 1) begin : g_version
      wire [31:0] end_s = end_s_of[32*first+:32];
      wire [31:0] maxend_s = maxend_s_of[32*first+:32];
      wire [31:0] maxwin_s = maxwin_s_of[32*first+:32];
      wire [31:0] end_r = end_r_of[32*first+:32];
      wire [31:0] maxend_r = maxend_r_of[32*first+:32];
      wire [31:0] finend_r = finend_r_of[32*first+:32];

      assign check_1_of[first] = earlier(seq_no, maxend_s) || seq_no == maxend_s;
      assign check_3_of[first] = earlier(ack_no, end_r) || ack_no == end_r;
      assign end_grows_of[first] = grows(seq_end, end_s);
      assign fin_acked_of[first] = !earlier(ack_no, finend_r);
      assign ack_is_s_end_of[first] = ack_no == end_s;
      assign ack_is_r_end_of[first] = ack_no == end_r;

      assign win_grows_own[first] = wins[0+:32] > maxwin_s;
      assign win_grows_own_new[first] = wins[32+:32] > maxwin_s;
      assign win_grows_ahead[first] = wins[64+:32] > maxwin_s;
      assign maxend_grows_own[first] = grows_sum(ack_limit[0+:32], ack_delta, maxend_r);
      assign maxend_grows_own_new[first] = grows_sum(ack_limit[32+:32], ack_delta, maxend_r);
      assign maxend_grows_ahead[first] = grows_sum(ack_limit[64+:32], ack_delta, maxend_r);
    end
  endgenerate

  // Check the pairs of two fields that can be picked, a stored version beside itself or
  // beside a version written ahead, and a version written ahead beside itself. Pair
  // first * VERSIONS + second takes the end of version first and the window of version
  // second.
  wire [VERSIONS*VERSIONS-1:0] check_2_pair;
  wire [VERSIONS*VERSIONS-1:0] check_4_pair;

  generate
    for (first = 0; first < VERSIONS; first = first + 1) begin : g_first
      for (second = 0; second < VERSIONS; second = second + 1) begin : g_second
        if (first == second || (first < STORED_VERSIONS) != (second < STORED_VERSIONS)) begin : g_pair
          assign check_2_pair[first*VERSIONS+second] = !sum_negative(
              seq_end, maxwin_r_of[32*second+:32], end_s_of[32*first+:32]
          );
          assign check_4_pair[first*VERSIONS+second] = !sum_negative(
              ack_no, maxwin_or_default(maxwin_s_of[32*second+:32]), end_r_of[32*first+:32]
          );
        end else begin : g_unused
          assign check_2_pair[first*VERSIONS+second] = 1'b0;
          assign check_4_pair[first*VERSIONS+second] = 1'b0;
        end
      end
    end
  endgenerate

  // Form the masks of the pairs
  wire [VERSIONS*VERSIONS-1:0] both_stored;
  wire [VERSIONS*VERSIONS-1:0] stored_first;
  wire [VERSIONS*VERSIONS-1:0] ahead_first;
  wire [VERSIONS*VERSIONS-1:0] both_ahead;

  generate
    for (first = 0; first < VERSIONS; first = first + 1) begin : g_mask_first
      for (second = 0; second < VERSIONS; second = second + 1) begin : g_mask_second
        assign both_stored[first*VERSIONS+second] = first == second && stored_version[first];
        assign stored_first[first*VERSIONS+second] = stored_version[first] && ahead_version[second];
        assign ahead_first[first*VERSIONS+second] = ahead_version[first] && stored_version[second];
        assign both_ahead[first*VERSIONS+second] = first == second && ahead_version[first];
      end
    end
  endgenerate

  // Pick the own window and limit by the scale two ahead. The pick is written as masks, not
  // as a choice, so that synthesis does not share one compare behind the late scale.
  wire [VERSIONS-1:0] win_grows_stored_scale;
  wire [VERSIONS-1:0] maxend_grows_stored_scale;

  assign win_grows_stored_scale = (win_grows_own & {VERSIONS{!new_scale}}) |
      (win_grows_own_new & {VERSIONS{new_scale}});
  assign maxend_grows_stored_scale = (maxend_grows_own & {VERSIONS{!new_scale}}) |
      (maxend_grows_own_new & {VERSIONS{new_scale}});

  // Pick the results, stored version first
  assign check_1 = {|(check_1_of & ahead_version), |(check_1_of & stored_version)};
  assign check_3 = {|(check_3_of & ahead_version), |(check_3_of & stored_version)};
  assign end_grows = {|(end_grows_of & ahead_version), |(end_grows_of & stored_version)};
  assign fin_acked = {|(fin_acked_of & ahead_version), |(fin_acked_of & stored_version)};
  assign ack_is_s_end = {|(ack_is_s_end_of & ahead_version), |(ack_is_s_end_of & stored_version)};
  assign ack_is_r_end = {|(ack_is_r_end_of & ahead_version), |(ack_is_r_end_of & stored_version)};
  assign check_2 = {
    |(check_2_pair & both_ahead),
    |(check_2_pair & ahead_first),
    |(check_2_pair & stored_first),
    |(check_2_pair & both_stored)
  };
  assign check_4 = {
    |(check_4_pair & both_ahead),
    |(check_4_pair & ahead_first),
    |(check_4_pair & stored_first),
    |(check_4_pair & both_stored)
  };
  assign win_grows = {
    |(win_grows_ahead & ahead_version),
    |(win_grows_ahead & stored_version),
    |(win_grows_stored_scale & ahead_version),
    |(win_grows_stored_scale & stored_version)
  };
  assign maxend_grows = {
    |(maxend_grows_ahead & ahead_version),
    |(maxend_grows_ahead & stored_version),
    |(maxend_grows_stored_scale & ahead_version),
    |(maxend_grows_stored_scale & stored_version)
  };

  // Find the liveness of the stored entry and of the one written two ahead, against every
  // timeout register and the entry's own timeout. An entry is live while now - seen <= timeout in
  // 32-bit arithmetic, that is while timeout + seen - now is at least 0 if the time has not
  // wrapped past seen, and at least 2^32 if it has. The register timeouts less the time
  // arrive precomputed, so each compare holds one carry chain, and the write two ahead
  // only picks a result.
  function live_from;
    // verilator lint_off UNUSEDSIGNAL
    input [33:0] margin;
    // verilator lint_on UNUSEDSIGNAL
    input ordered;
    begin
      live_from = !margin[33] && (ordered || margin[32]);
    end
  endfunction

  function [33:0] margin_of;
    input [31:0] timeout;
    input [31:0] last_seen;
    input [31:0] time_now;
    reg [33:0] sum;
    // verilator lint_off UNUSEDSIGNAL
    reg [33:0] majority;
    // verilator lint_on UNUSEDSIGNAL
    begin
      sum = {2'b00, timeout} ^ {2'b00, last_seen} ^ {2'b11, ~time_now};
      majority = ({2'b00, timeout} & {2'b00, last_seen}) |
          ({2'b00, timeout} & {2'b11, ~time_now}) | ({2'b00, last_seen} & {2'b11, ~time_now});
      margin_of = sum + {majority[32:0], 1'b1};
    end
  endfunction

  reg     [    31:0] seen              [0:1];
  reg     [    31:0] tmo               [0:1];
  reg                in_order;
  reg                in_order_next;
  reg     [     1:0] tmo_ge1_of;
  reg     [     1:0] tmo_ge2_of;
  reg     [     1:0] live_tmo_of       [0:1];
  reg     [     1:0] live_host_of      [0:1];
  reg     [     1:0] live_ahead_host_of[0:1];
  reg     [2*NT-1:0] live_reg_of       [0:1];

  integer            source;
  integer            state_index;

  always @* begin
    seen[0] = stored_seen;
    tmo[0]  = stored_tmo;
    seen[1] = written_seen;
    tmo[1]  = written_tmo;
    for (source = 0; source < 2; source = source + 1) begin
      in_order = now >= seen[source];
      in_order_next = now_next >= seen[source];
      tmo_ge1_of[source] = tmo[source] != 32'd0;
      tmo_ge2_of[source] = |tmo[source][31:1];
      for (state_index = 0; state_index < NT; state_index = state_index + 1) begin
        live_reg_of[source][state_index] =
            live_from(timeout_margin[34*state_index+:34] + {2'b00, seen[source]}, in_order);
        live_reg_of[source][NT+state_index] = live_from(
            timeout_margin_next[34*state_index+:34] + {2'b00, seen[source]}, in_order_next);
      end
      live_tmo_of[source][0] = live_from(margin_of(tmo[source], seen[source], now), in_order);
      live_tmo_of[source][1] =
          live_from(margin_of(tmo[source], seen[source], now_next), in_order_next);
      live_host_of[source][0] = live_from(margin_of(host_tmo, seen[source], now), in_order);
      live_host_of[source][1] =
          live_from(margin_of(host_tmo, seen[source], now_next), in_order_next);
      live_ahead_host_of[source][0] =
          live_from(margin_of(ahead_host_tmo, seen[source], now), in_order);
      live_ahead_host_of[source][1] =
          live_from(margin_of(ahead_host_tmo, seen[source], now_next), in_order_next);
    end
  end

  assign tmo_ge1 = tmo_ge1_of[written];
  assign tmo_ge2 = tmo_ge2_of[written];

  always @* begin
    live_reg = live_reg_of[written];
    live_tmo = live_tmo_of[written];
    live_host = live_host_of[written];
    live_ahead_host = live_ahead_host_of[written];
  end

endmodule
