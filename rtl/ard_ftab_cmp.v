// Window and age compares ahead of the update loop

`include "ard_defs.vh"

module ard_ftab_cmp (
    // Stored fields of the sending side S and the other side R
    input wire [31:0] stored_end_s,
    input wire [31:0] stored_maxend_s,
    input wire [31:0] stored_maxwin_s,
    input wire [31:0] stored_end_r,
    input wire [31:0] stored_maxend_r,
    input wire [31:0] stored_maxwin_r,
    input wire [31:0] stored_finend_r,
    input wire [31:0] stored_seen,
    input wire [31:0] stored_tmo,

    // Own packet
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

    // Age of the stored entry
    input wire [                    31:0] now,
    input wire [32*`ARD_NUM_TIMEOUTS-1:0] timeouts,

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
  reg [31:0] maxend_r[0:1];
  reg [31:0] maxwin_r[0:1];
  reg [31:0] finend_r[0:1];
  reg [31:0] wins[0:1];
  reg [31:0] ack_limit[0:1];

  always @* begin
    end_s[0]     = stored_end_s;
    maxend_s[0]  = stored_maxend_s;
    maxwin_s[0]  = stored_maxwin_s;
    end_r[0]     = stored_end_r;
    maxend_r[0]  = stored_maxend_r;
    maxwin_r[0]  = stored_maxwin_r;
    finend_r[0]  = stored_finend_r;

    // A host entry writes zeros, a packet writes its own side or the other
    end_s[1]     = (ahead_host || !ahead_same_side) ? 32'd0 : ahead_end;
    maxend_s[1]  = ahead_host ? 32'd0 : (ahead_same_side ? ahead_end_limit : ahead_ack_limit);
    maxwin_s[1]  = (ahead_host || !ahead_same_side) ? 32'd0 : ahead_wins_min1;
    end_r[1]     = (ahead_host || ahead_same_side) ? 32'd0 : ahead_end;
    maxend_r[1]  = ahead_host ? 32'd0 : (ahead_same_side ? ahead_ack_limit : ahead_end_limit);
    maxwin_r[1]  = (ahead_host || ahead_same_side) ? 32'd0 : ahead_wins_min1;
    finend_r[1]  = (ahead_host || ahead_same_side) ? 32'd0 : ahead_end;

    wins[0]      = wins_stored;
    wins[1]      = wins_ahead;
    ack_limit[0] = ack_limit_stored;
    ack_limit[1] = ack_limit_ahead;
  end

  reg [31:0] diff;
  reg [31:0] maxwin_used;

  integer first;
  integer second;

  // Signed 32-bit window checks in every version
  always @* begin
    for (first = 0; first < 2; first = first + 1) begin
      diff = seq_no - maxend_s[first];
      check_1[first] = diff[31] || diff == 32'd0;

      diff = ack_no - end_r[first];
      check_3[first] = diff[31] || diff == 32'd0;

      diff = seq_end - end_s[first];
      end_grows[first] = !diff[31] && diff != 32'd0;

      diff = ack_no - finend_r[first];
      fin_acked[first] = !diff[31];

      ack_is_s_end[first] = ack_no == end_s[first];
      ack_is_r_end[first] = ack_no == end_r[first];

      for (second = 0; second < 2; second = second + 1) begin
        diff = seq_end - (end_s[first] - maxwin_r[second]);
        check_2[first*2+second] = !diff[31];

        maxwin_used = maxwin_s[second] != 32'd0 ? maxwin_s[second] : MAXWIN_DEFAULT;
        diff = ack_no - (end_r[first] - maxwin_used);
        check_4[first*2+second] = !diff[31];

        win_grows[first*2+second] = wins[first] > maxwin_s[second];

        diff = ack_limit[first] - maxend_r[second];
        maxend_grows[first*2+second] = !diff[31] && diff != 32'd0;
      end
    end
  end

  // Age against every timeout register and the stored timeout
  wire [31:0] age;
  wire [31:0] age_next;

  integer state_index;

  assign age = now - stored_seen;
  assign age_next = age + 32'd1;
  assign tmo_ge1 = stored_tmo != 32'd0;
  assign tmo_ge2 = |stored_tmo[31:1];

  always @* begin
    for (state_index = 0; state_index < NT; state_index = state_index + 1) begin
      live_reg[state_index]    = age <= timeouts[32*state_index+:32];
      live_reg[NT+state_index] = age_next <= timeouts[32*state_index+:32];
    end
    live_tmo[0] = age <= stored_tmo;
    live_tmo[1] = age_next <= stored_tmo;
  end

endmodule
