// Window and age compares ahead of the update loop

`include "ard_defs.vh"

module ard_ftab_cmp (
    // Stored fields of the sending side S and the other side R
    input wire [31:0] stored_end_s,
    input wire [31:0] stored_maxend_s,
    input wire [31:0] stored_maxwin_s,
    input wire [31:0] stored_end_r,
    input wire [31:0] stored_maxend_0,
    input wire [31:0] stored_maxend_1,
    input wire [31:0] stored_maxwin_r,
    input wire [31:0] stored_finend_r,
    input wire [31:0] stored_seen,
    input wire [31:0] stored_tmo,

    // Entry as the operation two ahead wrote it, in place of the stored one when written
    input wire        written,
    input wire [31:0] written_seen,
    input wire [31:0] written_tmo,

    // Own packet, sent from side 1 when side is set
    input wire        side,
    input wire [31:0] seq_no,
    input wire [31:0] ack_no,
    input wire [31:0] seq_end,
    input wire [31:0] wins_stored,
    input wire [31:0] wins_ahead,
    input wire [31:0] ack_limit_stored,
    input wire [31:0] ack_limit_ahead,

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
    output wire                           tmo_ge1,
    output wire                           tmo_ge2
);

  localparam NT = `ARD_NUM_TIMEOUTS;
  localparam [31:0] MAXWIN_DEFAULT = 32'd66000;

  // Entry field versions: stored, written by a packet one ahead from this side or the other
  // with its stored or its new scale, and written by a host
  localparam V_STORED = 0;
  localparam V_SAME = 1;
  localparam V_SAME_NEW_SCALE = 2;
  localparam V_OTHER = 3;
  localparam V_OTHER_NEW_SCALE = 4;
  localparam V_HOST = 5;
  localparam VERSIONS = 6;

  // Compare every version, so that the relation to the operation one ahead only picks a
  // result. Each version is a flat slice and the compares are continuous assignments,
  // because a function called from more than one process gives some front ends several
  // drivers of its variables.
  wire [32*VERSIONS-1:0] end_s_of;
  wire [32*VERSIONS-1:0] maxend_s_of;
  wire [32*VERSIONS-1:0] maxwin_s_of;
  wire [32*VERSIONS-1:0] end_r_of;
  wire [32*VERSIONS-1:0] maxend_r_of;
  wire [32*VERSIONS-1:0] maxwin_r_of;
  wire [32*VERSIONS-1:0] finend_r_of;

  // Fill the versions, host first
  assign end_s_of = {32'd0, 64'd0, {2{ahead_end}}, stored_end_s};
  assign maxend_s_of = {32'd0, ahead_ack_limit, ahead_end_limit, stored_maxend_s};
  assign maxwin_s_of = {32'd0, 64'd0, ahead_wins_min1, stored_maxwin_s};
  assign end_r_of = {32'd0, {2{ahead_end}}, 64'd0, stored_end_r};
  assign maxwin_r_of = {32'd0, ahead_wins_min1, 64'd0, stored_maxwin_r};
  assign finend_r_of = {32'd0, {2{ahead_end}}, 64'd0, stored_finend_r};

  // Leave the stored slot of the other side's limit empty, as it depends on the side
  assign maxend_r_of = {32'd0, ahead_end_limit, ahead_ack_limit, 32'd0};

  // Pick the version the operation one ahead writes
  wire [VERSIONS-1:0] ahead_version;

  assign ahead_version[V_STORED] = 1'b0;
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

  // Take the sign of a + b - c in carry-save form, so that one carry chain remains
  function sum_negative;
    input [31:0] a;
    input [31:0] b;
    input [31:0] c;
    reg [31:0] sum;
    reg [31:0] carry;
    // verilator lint_off UNUSEDSIGNAL
    reg [31:0] total;
    // verilator lint_on UNUSEDSIGNAL
    begin
      sum = a ^ b ^ ~c;
      carry = {(a[30:0] & b[30:0]) | (a[30:0] & ~c[30:0]) | (b[30:0] & ~c[30:0]), 1'b1};
      total = sum + carry;
      sum_negative = total[31];
    end
  endfunction

  function [31:0] maxwin_or_default;
    input [31:0] maxwin;
    begin
      maxwin_or_default = maxwin != 32'd0 ? maxwin : MAXWIN_DEFAULT;
    end
  endfunction

  // Window checks on every version. The two-field checks are made with the stored value of
  // one field and a version of the other, and with a version of both.
  wire [VERSIONS-1:0] check_1_of;
  wire [VERSIONS-1:0] check_3_of;
  wire [VERSIONS-1:0] end_grows_of;
  wire [VERSIONS-1:0] fin_acked_of;
  wire [VERSIONS-1:0] ack_is_s_end_of;
  wire [VERSIONS-1:0] ack_is_r_end_of;
  wire [VERSIONS-1:0] check_2_end_stored;
  wire [VERSIONS-1:0] check_2_maxwin_stored;
  wire [VERSIONS-1:0] check_2_both;
  wire [VERSIONS-1:0] check_4_end_stored;
  wire [VERSIONS-1:0] check_4_maxwin_stored;
  wire [VERSIONS-1:0] check_4_both;
  wire [VERSIONS-1:0] win_grows_stored;
  wire [VERSIONS-1:0] win_grows_ahead;
  wire [VERSIONS-1:0] maxend_grows_stored;
  wire [VERSIONS-1:0] maxend_grows_ahead;

  genvar version;

  generate
    for (version = 0; version < VERSIONS; version = version + 1) begin : g_version
      wire [31:0] end_s = end_s_of[32*version+:32];
      wire [31:0] maxend_s = maxend_s_of[32*version+:32];
      wire [31:0] maxwin_s = maxwin_s_of[32*version+:32];
      wire [31:0] end_r = end_r_of[32*version+:32];
      wire [31:0] maxend_r = maxend_r_of[32*version+:32];
      wire [31:0] maxwin_r = maxwin_r_of[32*version+:32];
      wire [31:0] finend_r = finend_r_of[32*version+:32];

      assign check_1_of[version] = earlier(seq_no, maxend_s) || seq_no == maxend_s;
      assign check_3_of[version] = earlier(ack_no, end_r) || ack_no == end_r;
      assign end_grows_of[version] = grows(seq_end, end_s);
      assign fin_acked_of[version] = !earlier(ack_no, finend_r);
      assign ack_is_s_end_of[version] = ack_no == end_s;
      assign ack_is_r_end_of[version] = ack_no == end_r;

      assign check_2_end_stored[version] = !sum_negative(seq_end, maxwin_r, stored_end_s);
      assign check_2_maxwin_stored[version] = !sum_negative(seq_end, stored_maxwin_r, end_s);
      assign check_2_both[version] = !sum_negative(seq_end, maxwin_r, end_s);

      assign check_4_end_stored[version] = !sum_negative(
          ack_no, maxwin_or_default(maxwin_s), stored_end_r
      );
      assign check_4_maxwin_stored[version] = !sum_negative(
          ack_no, maxwin_or_default(stored_maxwin_s), end_r
      );
      assign check_4_both[version] = !sum_negative(ack_no, maxwin_or_default(maxwin_s), end_r);

      assign win_grows_stored[version] = wins_stored > maxwin_s;
      assign win_grows_ahead[version] = wins_ahead > maxwin_s;
      assign maxend_grows_stored[version] = grows(ack_limit_stored, maxend_r);
      assign maxend_grows_ahead[version] = grows(ack_limit_ahead, maxend_r);
    end
  endgenerate

  // Compare both stored limits of the other side, so that the side only picks a result
  wire [1:0] maxend_grows_side_0;
  wire [1:0] maxend_grows_side_1;

  assign maxend_grows_side_0 = {
    grows(ack_limit_ahead, stored_maxend_1), grows(ack_limit_stored, stored_maxend_1)
  };
  assign maxend_grows_side_1 = {
    grows(ack_limit_ahead, stored_maxend_0), grows(ack_limit_stored, stored_maxend_0)
  };

  // Pick the stored version and the one written ahead
  assign check_1 = {|(check_1_of & ahead_version), check_1_of[V_STORED]};
  assign check_3 = {|(check_3_of & ahead_version), check_3_of[V_STORED]};
  assign end_grows = {|(end_grows_of & ahead_version), end_grows_of[V_STORED]};
  assign fin_acked = {|(fin_acked_of & ahead_version), fin_acked_of[V_STORED]};
  assign ack_is_s_end = {|(ack_is_s_end_of & ahead_version), ack_is_s_end_of[V_STORED]};
  assign ack_is_r_end = {|(ack_is_r_end_of & ahead_version), ack_is_r_end_of[V_STORED]};
  assign check_2 = {
    |(check_2_both & ahead_version),
    |(check_2_maxwin_stored & ahead_version),
    |(check_2_end_stored & ahead_version),
    check_2_end_stored[V_STORED]
  };
  assign check_4 = {
    |(check_4_both & ahead_version),
    |(check_4_maxwin_stored & ahead_version),
    |(check_4_end_stored & ahead_version),
    check_4_end_stored[V_STORED]
  };
  assign win_grows = {
    |(win_grows_ahead & ahead_version),
    win_grows_ahead[V_STORED],
    |(win_grows_stored & ahead_version),
    win_grows_stored[V_STORED]
  };
  assign maxend_grows = {
    |(maxend_grows_ahead & ahead_version),
    side ? maxend_grows_side_1[1] : maxend_grows_side_0[1],
    |(maxend_grows_stored & ahead_version),
    side ? maxend_grows_side_1[0] : maxend_grows_side_0[0]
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

  reg     [    31:0] seen          [0:1];
  reg     [    31:0] tmo           [0:1];
  reg                in_order;
  reg                in_order_next;
  reg     [     1:0] tmo_ge1_of;
  reg     [     1:0] tmo_ge2_of;
  reg     [     1:0] live_tmo_of   [0:1];
  reg     [2*NT-1:0] live_reg_of   [0:1];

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
    end
  end

  assign tmo_ge1 = tmo_ge1_of[written];
  assign tmo_ge2 = tmo_ge2_of[written];

  always @* begin
    live_reg = live_reg_of[written];
    live_tmo = live_tmo_of[written];
  end

endmodule
