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

    // Values the operation one ahead may write
    input wire        ahead_same_side,
    input wire        ahead_host,
    input wire [31:0] ahead_end,
    input wire [31:0] ahead_wins_min1,
    input wire [31:0] ahead_end_limit,
    input wire [31:0] ahead_ack_limit,

    // Time of this operation, and the register timeouts less it and less the next microsecond
    input wire [                    31:0] now,
    input wire [                    31:0] now_next,
    input wire [34*`ARD_NUM_TIMEOUTS-1:0] timeout_margin,
    input wire [34*`ARD_NUM_TIMEOUTS-1:0] timeout_margin_next,

    // Versions by source, 0 stored and 1 written ahead, pairs indexed {first, second}
    output reg [1:0] check_1,
    output reg [3:0] check_2,
    output reg [1:0] check_3,
    output reg [3:0] check_4,
    output reg [3:0] win_grows,
    output reg [1:0] end_grows,
    output reg [3:0] maxend_grows,
    output reg [1:0] fin_acked,
    output reg [1:0] ack_is_s_end,
    output reg [1:0] ack_is_r_end,

    // Liveness of the stored entry one and two microseconds on
    output reg  [2*`ARD_NUM_TIMEOUTS-1:0] live_reg,
    output reg  [                    1:0] live_tmo,
    output wire                           tmo_ge1,
    output wire                           tmo_ge2
);

  localparam NT = `ARD_NUM_TIMEOUTS;
  localparam [31:0] MAXWIN_DEFAULT = 32'd66000;

  // Field values, stored and written ahead
  reg [31:0] end_s[0:1];
  reg [31:0] maxend_s[0:1];
  reg [31:0] maxwin_s[0:1];
  reg [31:0] end_r[0:1];
  reg [31:0] maxwin_r[0:1];
  reg [31:0] finend_r[0:1];
  reg [31:0] wins[0:1];
  reg [31:0] ack_limit[0:1];

  always @* begin
    end_s[0]     = stored_end_s;
    maxend_s[0]  = stored_maxend_s;
    maxwin_s[0]  = stored_maxwin_s;
    end_r[0]     = stored_end_r;
    maxwin_r[0]  = stored_maxwin_r;
    finend_r[0]  = stored_finend_r;

    // A host entry writes zeros, a packet writes its own side or the other
    end_s[1]     = (ahead_host || !ahead_same_side) ? 32'd0 : ahead_end;
    maxend_s[1]  = ahead_host ? 32'd0 : (ahead_same_side ? ahead_end_limit : ahead_ack_limit);
    maxwin_s[1]  = (ahead_host || !ahead_same_side) ? 32'd0 : ahead_wins_min1;
    end_r[1]     = (ahead_host || ahead_same_side) ? 32'd0 : ahead_end;
    maxwin_r[1]  = (ahead_host || ahead_same_side) ? 32'd0 : ahead_wins_min1;
    finend_r[1]  = (ahead_host || ahead_same_side) ? 32'd0 : ahead_end;

    wins[0]      = wins_stored;
    wins[1]      = wins_ahead;
    ack_limit[0] = ack_limit_stored;
    ack_limit[1] = ack_limit_ahead;
  end

  // Only the sign of each difference is read
  // verilator lint_off UNUSEDSIGNAL
  reg [31:0] diff;
  // verilator lint_on UNUSEDSIGNAL
  reg [31:0] maxwin_used;

  integer first;
  integer second;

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

  // Signed 32-bit window checks in every version
  always @* begin
    for (first = 0; first < 2; first = first + 1) begin
      diff = seq_no - maxend_s[first];
      check_1[first] = diff[31] || seq_no == maxend_s[first];

      diff = ack_no - end_r[first];
      check_3[first] = diff[31] || ack_no == end_r[first];

      diff = seq_end - end_s[first];
      end_grows[first] = !diff[31] && seq_end != end_s[first];

      diff = ack_no - finend_r[first];
      fin_acked[first] = !diff[31];

      ack_is_s_end[first] = ack_no == end_s[first];
      ack_is_r_end[first] = ack_no == end_r[first];

      for (second = 0; second < 2; second = second + 1) begin
        check_2[first*2+second] = !sum_negative(seq_end, maxwin_r[second], end_s[first]);

        maxwin_used = maxwin_s[second] != 32'd0 ? maxwin_s[second] : MAXWIN_DEFAULT;
        check_4[first*2+second] = !sum_negative(ack_no, maxwin_used, end_r[first]);

        win_grows[first*2+second] = wins[first] > maxwin_s[second];

      end
    end
  end

  // Compare every source of the late limit operand, so that the side and the operation
  // ahead only pick a result
  function grows;
    input [31:0] limit;
    input [31:0] stored;
    // verilator lint_off UNUSEDSIGNAL
    reg [31:0] difference;
    // verilator lint_on UNUSEDSIGNAL
    begin
      difference = limit - stored;
      grows = !difference[31] && limit != stored;
    end
  endfunction

  always @* begin
    for (first = 0; first < 2; first = first + 1) begin
      maxend_grows[first*2] = side ? grows(ack_limit[first], stored_maxend_0) :
          grows(ack_limit[first], stored_maxend_1);
      if (ahead_host) begin
        maxend_grows[first*2+1] = grows(ack_limit[first], 32'd0);
      end else if (ahead_same_side) begin
        maxend_grows[first*2+1] = grows(ack_limit[first], ahead_ack_limit);
      end else begin
        maxend_grows[first*2+1] = grows(ack_limit[first], ahead_end_limit);
      end
    end
  end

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
