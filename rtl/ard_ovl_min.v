// Overlay minimum tree stage

module ard_ovl_min #(
    parameter IN_COUNT = 256,
    parameter CAND_W   = 23,
    parameter PRIO_LSB = 10,
    parameter PRIO_W   = 12
) (
    input wire aclk,
    input wire aresetn,

    input wire                       in_valid,
    input wire [CAND_W*IN_COUNT-1:0] in_cand,

    output reg                           out_valid_reg,
    output reg [CAND_W*(IN_COUNT/4)-1:0] out_cand_reg
);

  localparam PAIR_COUNT = IN_COUNT / 2;
  localparam OUT_COUNT = IN_COUNT / 4;
  localparam VALID_BIT = CAND_W - 1;

  wire [CAND_W*PAIR_COUNT-1:0] pair_cand;
  wire [ CAND_W*OUT_COUNT-1:0] out_cand;

  // Keep the left (lower slot) candidate unless the right one ranks first
  function [CAND_W-1:0] better;
    input [CAND_W-1:0] left;
    input [CAND_W-1:0] right;
    begin
      if (left[VALID_BIT] &&
          (!right[VALID_BIT] || left[PRIO_LSB+:PRIO_W] <= right[PRIO_LSB+:PRIO_W])) begin
        better = left;
      end else begin
        better = right;
      end
    end
  endfunction

  // Two tree levels
  genvar node;
  generate
    for (node = 0; node < PAIR_COUNT; node = node + 1) begin : g_pair
      assign pair_cand[CAND_W*node+:CAND_W] = better(
          in_cand[CAND_W*2*node+:CAND_W], in_cand[CAND_W*(2*node+1)+:CAND_W]
      );
    end

    for (node = 0; node < OUT_COUNT; node = node + 1) begin : g_out
      assign out_cand[CAND_W*node+:CAND_W] = better(
          pair_cand[CAND_W*2*node+:CAND_W], pair_cand[CAND_W*(2*node+1)+:CAND_W]
      );
    end
  endgenerate

  // Register the stage
  always @(posedge aclk) begin
    if (!aresetn) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= in_valid;
    end
  end

  always @(posedge aclk) begin
    out_cand_reg <= out_cand;
  end

endmodule
