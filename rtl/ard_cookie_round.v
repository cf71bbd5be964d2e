// SipHash half round stage

module ard_cookie_round #(
    parameter HALF = 0
) (
    input wire aclk,

    input  wire [255:0] state_in,
    input  wire [ 63:0] mask_v0,
    input  wire [ 63:0] mask_v2,
    input  wire [ 63:0] mask_v3,
    output reg  [255:0] state_reg
);

  localparam LANE_W = 64;
  localparam HALF_LANE = LANE_W / 2;
  localparam ROTATE_V1_FIRST = 13;
  localparam ROTATE_V3_FIRST = 16;
  localparam ROTATE_V3_SECOND = 21;
  localparam ROTATE_V1_SECOND = 17;

  function [LANE_W-1:0] rotate_left;
    input [LANE_W-1:0] lane;
    input integer amount;
    begin
      rotate_left = (lane << amount) | (lane >> (LANE_W - amount));
    end
  endfunction

  wire [LANE_W-1:0] v0;
  wire [LANE_W-1:0] v1;
  wire [LANE_W-1:0] v2;
  wire [LANE_W-1:0] v3;

  assign v0 = state_in[0*LANE_W+:LANE_W];
  assign v1 = state_in[1*LANE_W+:LANE_W];
  assign v2 = state_in[2*LANE_W+:LANE_W];
  assign v3 = state_in[3*LANE_W+:LANE_W];

  // One add per lane pair
  wire [LANE_W-1:0] addend_v0;
  wire [LANE_W-1:0] addend_v2;
  wire [LANE_W-1:0] sum_v0;
  wire [LANE_W-1:0] sum_v2;

  assign addend_v0 = HALF == 0 ? v1 : v3;
  assign addend_v2 = HALF == 0 ? v3 : v1;

  ard_cookie_add u_add_v0 (
      .left (v0),
      .right(addend_v0),
      .sum  (sum_v0)
  );

  ard_cookie_add u_add_v2 (
      .left (v2),
      .right(addend_v2),
      .sum  (sum_v2)
  );

  // Rotate and mix in the message words
  reg [LANE_W-1:0] v0_next;
  reg [LANE_W-1:0] v1_next;
  reg [LANE_W-1:0] v2_next;
  reg [LANE_W-1:0] v3_next;

  always @* begin
    if (HALF == 0) begin
      v0_next = rotate_left(sum_v0, HALF_LANE) ^ mask_v0;
      v1_next = rotate_left(v1, ROTATE_V1_FIRST) ^ sum_v0;
      v2_next = sum_v2 ^ mask_v2;
      v3_next = (rotate_left(v3, ROTATE_V3_FIRST) ^ mask_v3) ^ sum_v2;
    end else begin
      v0_next = sum_v0 ^ mask_v0;
      v1_next = rotate_left(v1, ROTATE_V1_SECOND) ^ sum_v2;
      v2_next = rotate_left(sum_v2, HALF_LANE) ^ mask_v2;
      v3_next = (rotate_left(v3, ROTATE_V3_SECOND) ^ mask_v3) ^ sum_v0;
    end
  end

  always @(posedge aclk) begin
    state_reg <= {v3_next, v2_next, v1_next, v0_next};
  end

endmodule
