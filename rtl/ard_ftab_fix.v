// Way flags after one older write

`include "ard_defs.vh"

module ard_ftab_fix #(
    parameter WAYS = `ARD_FT_WAYS
) (
    input wire [4*WAYS-1:0] key_equal_in,
    input wire [4*WAYS-1:0] live_in,
    input wire [4*WAYS-1:0] live_ahead_in,

    // The older write and how it relates to this operation
    input wire [       3:0] same_bucket,
    input wire [4*WAYS-1:0] wr_way,
    input wire              wr_scan,
    input wire              wr_new_key,
    input wire [       1:0] wr_live_at,
    input wire              wr_flushed,
    input wire [4*WAYS-1:0] wr_valid,
    input wire              key_same,
    input wire              late,
    input wire              late_ahead,

    output reg [4*WAYS-1:0] key_equal_out,
    output reg [4*WAYS-1:0] live_out,
    output reg [4*WAYS-1:0] live_ahead_out
);

  localparam SLOTS = 4 * WAYS;

  wire entry_live;
  wire entry_live_ahead;

  assign entry_live = wr_live_at[late] && !wr_flushed;
  assign entry_live_ahead = wr_live_at[late_ahead] && !wr_flushed;

  integer slot;

  // Take the written entry, or drop the entries the scanner removed
  always @* begin
    key_equal_out  = key_equal_in;
    live_out       = live_in;
    live_ahead_out = live_ahead_in;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (same_bucket[slot/WAYS] && wr_way[slot]) begin
        key_equal_out[slot]  = wr_new_key ? key_same : key_equal_in[slot];
        live_out[slot]       = entry_live;
        live_ahead_out[slot] = entry_live_ahead;
      end else if (same_bucket[slot/WAYS] && wr_scan) begin
        live_out[slot]       = live_in[slot] && wr_valid[slot];
        live_ahead_out[slot] = live_ahead_in[slot] && wr_valid[slot];
      end
    end
  end

endmodule
