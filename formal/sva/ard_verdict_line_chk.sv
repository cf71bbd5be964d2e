// Delay line tracked-beat checker

`include "ard_defs.vh"

module ard_verdict_line_chk #(
    parameter int L = `ARD_L
) (
    input logic                   clk,
    input logic                   aresetn,
    input logic                   track,
    input logic                   s_valid,
    input logic [`ARD_DATA_W-1:0] s_data,
    input logic [`ARD_KEEP_W-1:0] s_keep,
    input logic                   s_last,
    input logic                   s_user,
    input logic                   exit_valid,
    input logic [`ARD_DATA_W-1:0] exit_data,
    input logic [`ARD_KEEP_W-1:0] exit_keep,
    input logic                   exit_last,
    input logic                   exit_user
);

  localparam int BEAT_W = `ARD_DATA_W + `ARD_KEEP_W + 2;
  localparam int AGE_W = $clog2(L + 1);
  localparam logic [AGE_W-1:0] AGE_EXIT = AGE_W'(L);

  logic [BEAT_W-1:0] s_beat;
  logic [BEAT_W-1:0] exit_beat;

  assign s_beat    = {s_user, s_last, s_keep, s_data};
  assign exit_beat = {exit_user, exit_last, exit_keep, exit_data};

  // Cycles since reset, held at L
  logic [AGE_W-1:0] since_reset_reg;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      since_reset_reg <= '0;
    end else if (since_reset_reg < AGE_EXIT) begin
      since_reset_reg <= since_reset_reg + AGE_W'(1);
    end
  end

  // Follow one input cycle, with or without a beat, to its exit cycle
  logic              tracking_reg;
  logic [ AGE_W-1:0] age_reg;
  logic              tracked_valid_reg;
  logic [BEAT_W-1:0] tracked_beat_reg;
  logic              due;

  assign due = tracking_reg && age_reg == AGE_EXIT;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      tracking_reg <= 1'b0;
    end else if (track && (!tracking_reg || due)) begin
      tracking_reg      <= 1'b1;
      age_reg           <= AGE_W'(1);
      tracked_valid_reg <= s_valid;
      tracked_beat_reg  <= s_beat;
    end else if (due) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg) begin
      age_reg <= age_reg + AGE_W'(1);
    end
  end

  // Exactly L cycles, unchanged, and nothing from before the reset
  a_line_valid :
  assert property (@(posedge clk) !(aresetn && due) || exit_valid == tracked_valid_reg)
  else
    $error(
        "ard_verdict: beat valid %b left as %b after %0d cycles", tracked_valid_reg, exit_valid, L
    );

  a_line_beat :
  assert property (@(posedge clk)
      !(aresetn && due && tracked_valid_reg) || exit_beat == tracked_beat_reg)
  else $error("ard_verdict: beat changed on its way through the delay line");

  a_line_quiet :
  assert property (@(posedge clk) !(aresetn && since_reset_reg != AGE_EXIT) || !exit_valid)
  else $error("ard_verdict: beat left %0d cycles after reset", since_reset_reg);

endmodule
