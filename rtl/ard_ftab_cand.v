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
  reg        win_zero_reg;
  reg [31:0] seq_end_reg;
  reg [31:0] ack_no_reg;
  reg [31:0] shifted            [0:15];
  reg [31:0] shifted_min1       [0:15];

  // Add the window into the 16 bits at each shift, and increment the upper bits apart. The
  // carries pick the upper bits a stage later, which keeps the window's carry chain at 16 bits.
  reg [31:0] low_mask;
  reg [15:0] end_addend;
  reg        end_carry;
  reg [16:0] end_low            [0:15];
  reg [16:0] ack_low            [0:15];
  reg [31:0] end_upper_plus1    [0:15];
  reg [31:0] ack_upper_plus1    [0:15];
  reg [16:0] end_low_reg        [0:15];
  reg [16:0] ack_low_reg        [0:15];
  reg [15:0] end_upper_plus1_reg[0:15];
  reg [15:0] ack_upper_plus1_reg[0:15];

  always @* begin
    for (shift = 0; shift < 16; shift = shift + 1) begin
      low_mask = ~(32'hffffffff << shift);
      end_addend = shift == 0 ? win | {15'd0, win_zero} : win;
      end_carry = shift != 0 && win_zero && &(seq_end | ~low_mask);
      end_low[shift] = {1'b0, seq_end[shift+:16]} + {1'b0, end_addend} + {16'd0, end_carry};
      ack_low[shift] = {1'b0, ack_no[shift+:16]} + {1'b0, win};

      // Increment the upper bits
      end_upper_plus1[shift] = (seq_end >> (shift + 16)) + 32'd1;
      ack_upper_plus1[shift] = (ack_no >> (shift + 16)) + 32'd1;
    end
  end

  always @(posedge aclk) begin
    win_reg <= win;
    win_zero_reg <= win_zero;
    seq_end_reg <= seq_end;
    ack_no_reg <= ack_no;
    for (shift = 0; shift < 16; shift = shift + 1) begin
      end_low_reg[shift] <= end_low[shift];
      ack_low_reg[shift] <= ack_low[shift];
      end_upper_plus1_reg[shift] <= end_upper_plus1[shift][15:0];
      ack_upper_plus1_reg[shift] <= ack_upper_plus1[shift][15:0];
    end
  end

  // Complete the sums from registers. The bits below the shift are the operand's own, or for
  // the sequence end its increment when the window is zero.
  reg [31:0] bottom_mask;
  reg [31:0] end_bottom;
  reg [31:0] end_upper;
  reg [31:0] ack_upper;

  always @* begin
    end_bottom = seq_end_reg + {31'd0, win_zero_reg};
    for (shift = 0; shift < 16; shift = shift + 1) begin
      bottom_mask = ~(32'hffffffff << shift);

      // Pick the upper bits by the carry
      end_upper = end_low_reg[shift][16] ? {16'd0, end_upper_plus1_reg[shift]} :
          seq_end_reg >> (shift + 16);
      ack_upper = ack_low_reg[shift][16] ? {16'd0, ack_upper_plus1_reg[shift]} :
          ack_no_reg >> (shift + 16);

      scaled_end[shift] = (end_upper << (shift + 16)) |
          ({16'd0, end_low_reg[shift][15:0]} << shift) | (end_bottom & bottom_mask);
      scaled_ack[shift] = (ack_upper << (shift + 16)) |
          ({16'd0, ack_low_reg[shift][15:0]} << shift) | (ack_no_reg & bottom_mask);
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
      end_limit[variant*32+:32] = scaled_end[scale[variant]];
      ack_limit[variant*32+:32] = scaled_ack[scale[variant]];
    end
  end

endmodule
