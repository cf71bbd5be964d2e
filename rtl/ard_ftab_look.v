// Flow table way flags

`include "ard_defs.vh"

module ard_ftab_look #(
    parameter WAYS = `ARD_FT_WAYS
) (
    input wire [4*WAYS*`ARD_FE_W-1:0] images,
    input wire [    `ARD_CANON_W-1:0] canon,
    input wire [       4*WAYS*32-1:0] age,
    input wire [       4*WAYS*32-1:0] age_ahead,
    input wire [     `ARD_RULE_W-1:0] frule,
    input wire                        fmark,

    output reg [4*WAYS-1:0] key_equal,
    output reg [4*WAYS-1:0] live,
    output reg [4*WAYS-1:0] live_ahead
);

  localparam FE_W = `ARD_FE_W;
  localparam SLOTS = 4 * WAYS;

  reg     [31:0] tmo;
  reg            valid;
  reg            flushed;

  integer        slot;

  // Compare every way with the key and its age with the timeout
  always @* begin
    key_equal  = {SLOTS{1'b0}};
    live       = {SLOTS{1'b0}};
    live_ahead = {SLOTS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      valid = images[slot*FE_W+`ARD_FE_VALID_LSB];
      tmo = images[slot*FE_W+`ARD_FE_TMO_LSB+:32];
      flushed = images[slot*FE_W+`ARD_FE_RULE_LSB+:`ARD_RULE_W] == frule &&
          images[slot*FE_W+`ARD_FE_FMARK_LSB] != fmark;
      key_equal[slot] = images[slot*FE_W+`ARD_FE_KEY_LSB+:`ARD_CANON_W] == canon;
      live[slot] = valid && !flushed && age[slot*32+:32] <= tmo;
      live_ahead[slot] = valid && !flushed && age_ahead[slot*32+:32] <= tmo;
    end
  end

endmodule
