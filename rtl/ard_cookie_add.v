// SipHash lane add

module ard_cookie_add (
    input  wire [63:0] left,
    input  wire [63:0] right,
    output wire [63:0] sum
);

  localparam LANE_W = 64;
  localparam BLOCK_W = 8;
  localparam BLOCKS = LANE_W / BLOCK_W;
  localparam TOP = BLOCKS - 1;

  // Every net of the block sums and of the carry network is kept. Without
  // that, synthesis merged the blocks back into a ripple chain where it saw
  // spare time, and the half round missed the clock in the whole design.

  // Carry out of each block below the top for a carry in of 0 and of 1
  wire [TOP-1:0] carry_out0;
  wire [TOP-1:1] carry_out1;

  // Carry into each block above the lowest
  (* keep *) wire [TOP:1] carry;

  // Lowest block
  wire [BLOCK_W:0] low_sum;

  assign low_sum = {1'b0, left[0+:BLOCK_W]} + {1'b0, right[0+:BLOCK_W]};
  assign carry_out0[0] = low_sum[BLOCK_W];
  assign sum[0+:BLOCK_W] = low_sum[BLOCK_W-1:0];

  // Middle blocks for either carry in
  genvar block;
  generate
    for (block = 1; block < TOP; block = block + 1) begin : g_block
      (* keep *)wire [BLOCK_W:0] sum_plain;
      (* keep *)wire [BLOCK_W:0] sum_plus1;

      assign sum_plain = {1'b0, left[BLOCK_W*block+:BLOCK_W]} + {1'b0, right[BLOCK_W*block+:BLOCK_W]};
      assign sum_plus1 = {1'b0, left[BLOCK_W*block+:BLOCK_W]} + {1'b0, right[BLOCK_W*block+:BLOCK_W]} +
          {{BLOCK_W{1'b0}}, 1'b1};
      assign carry_out0[block] = sum_plain[BLOCK_W];
      assign carry_out1[block] = sum_plus1[BLOCK_W];
      assign sum[BLOCK_W*block+:BLOCK_W] = carry[block] ? sum_plus1[BLOCK_W-1:0] : sum_plain[BLOCK_W-1:0];
    end
  endgenerate

  // Top block, whose carry out is dropped
  (* keep *)wire [BLOCK_W-1:0] top_plain;
  (* keep *)wire [BLOCK_W-1:0] top_plus1;

  assign top_plain = left[BLOCK_W*TOP+:BLOCK_W] + right[BLOCK_W*TOP+:BLOCK_W];
  assign top_plus1 = left[BLOCK_W*TOP+:BLOCK_W] + right[BLOCK_W*TOP+:BLOCK_W] + {{(BLOCK_W - 1) {1'b0}}, 1'b1};
  assign sum[BLOCK_W*TOP+:BLOCK_W] = carry[TOP] ? top_plus1 : top_plain;

  // Group the block carries of blocks 2 to 6
  (* keep *)wire group_out0_3_2;
  (* keep *)wire group_out1_3_2;
  (* keep *)wire group_out0_5_4;
  (* keep *)wire group_out1_5_4;
  (* keep *)wire group_out0_6_4;
  (* keep *)wire group_out1_6_4;

  assign group_out0_3_2 = carry_out0[2] ? carry_out1[3] : carry_out0[3];
  assign group_out1_3_2 = carry_out1[2] ? carry_out1[3] : carry_out0[3];
  assign group_out0_5_4 = carry_out0[4] ? carry_out1[5] : carry_out0[5];
  assign group_out1_5_4 = carry_out1[4] ? carry_out1[5] : carry_out0[5];
  assign group_out0_6_4 = group_out0_5_4 ? carry_out1[6] : carry_out0[6];
  assign group_out1_6_4 = group_out1_5_4 ? carry_out1[6] : carry_out0[6];

  // Carry into each block, three levels deep
  assign carry[1] = carry_out0[0];
  assign carry[2] = carry[1] ? carry_out1[1] : carry_out0[1];
  assign carry[3] = carry[2] ? carry_out1[2] : carry_out0[2];
  assign carry[4] = carry[2] ? group_out1_3_2 : group_out0_3_2;
  assign carry[5] = carry[4] ? carry_out1[4] : carry_out0[4];
  assign carry[6] = carry[4] ? group_out1_5_4 : group_out0_5_4;
  assign carry[7] = carry[4] ? group_out1_6_4 : group_out0_6_4;

endmodule
