// Candidate entry and own window values

`include "ard_defs.vh"

module ard_ftab_cand #(
    parameter WAYS = `ARD_FT_WAYS
) (
    input wire aclk,

    input wire [4*WAYS*`ARD_FE_W-1:0] images,
    input wire [          4*WAYS-1:0] key_equal,
    input wire [          4*WAYS-1:0] live_ahead,

    // Own packet, with its window and sums one stage earlier
    input wire        side,
    input wire        syn,
    input wire [15:0] win,
    input wire        win_zero,
    input wire [31:0] seq_end,
    input wire [31:0] ack_no,

    // Scales that the two writes ahead may leave on this side
    input wire [3:0] scale_two_ahead,
    input wire [3:0] scale_one_ahead,

    output reg [   4*WAYS-1:0] cand,
    output reg [`ARD_FE_W-1:0] cand_entry,

    // Window values for the stored scale, the scale two ahead and one ahead
    output reg [3*32-1:0] wins,
    output reg [3*32-1:0] wins_min1,
    output reg [3*32-1:0] end_limit,
    output reg [3*32-1:0] ack_limit
);

  localparam FE_W = `ARD_FE_W;
  localparam SLOTS = 4 * WAYS;

  reg [3:0] scale[0:2];
  reg [31:0] scaled[0:15];
  reg [31:0] scaled_min1[0:15];
  reg [31:0] scaled_end[0:15];
  reg [31:0] scaled_ack[0:15];

  integer slot;
  integer variant;
  integer shift;

  // Pick the one way that holds the key
  always @* begin
    cand = key_equal & live_ahead;
    cand_entry = {FE_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      cand_entry = cand_entry | ({FE_W{cand[slot]}} & images[slot*FE_W+:FE_W]);
    end
  end

  // Form the sums for every scale a stage ahead, so that the stored scale only steers a mux
  reg [15:0] win_reg;
  reg [31:0] shifted[0:15];
  reg [31:0] shifted_min1[0:15];
  reg [31:0] scaled_end_reg[0:15];
  reg [31:0] scaled_ack_reg[0:15];

  always @* begin
    for (shift = 0; shift < 16; shift = shift + 1) begin
      scaled[shift] = {16'd0, win} << shift;
      scaled_min1[shift] = scaled[shift] | {31'd0, win_zero};
      scaled_end[shift] = seq_end + scaled_min1[shift];
      scaled_ack[shift] = ack_no + scaled[shift];
    end
  end

  always @(posedge aclk) begin
    win_reg <= win;
    for (shift = 0; shift < 16; shift = shift + 1) begin
      scaled_end_reg[shift] <= scaled_end[shift];
      scaled_ack_reg[shift] <= scaled_ack[shift];
    end
  end

  always @* begin
    for (shift = 0; shift < 16; shift = shift + 1) begin
      shifted[shift] = {16'd0, win_reg} << shift;
      shifted_min1[shift] = win_reg == 16'd0 ? 32'd1 : shifted[shift];
    end
  end

  // A SYN carries its window unscaled
  always @* begin
    if (side) begin
      scale[0] = cand_entry[`ARD_FE_WR1_LSB+`ARD_WR_SCALE_LSB+:4];
    end else begin
      scale[0] = cand_entry[`ARD_FE_WR0_LSB+`ARD_WR_SCALE_LSB+:4];
    end
    scale[1] = scale_two_ahead;
    scale[2] = scale_one_ahead;
    for (variant = 0; variant < 3; variant = variant + 1) begin
      if (syn) begin
        scale[variant] = 4'd0;
      end
      wins[variant*32+:32] = shifted[scale[variant]];
      wins_min1[variant*32+:32] = shifted_min1[scale[variant]];
      end_limit[variant*32+:32] = scaled_end_reg[scale[variant]];
      ack_limit[variant*32+:32] = scaled_ack_reg[scale[variant]];
    end
  end

endmodule
