// Per-port key queue

`include "ard_defs.vh"

module ard_slot_keyq (
    input  wire                  aclk,
    input  wire                  aresetn,
    input  wire                  key_valid,
    input  wire [`ARD_KEY_W-1:0] key_data,
    input  wire                  slot_here,
    output wire                  head_valid,
    output wire [`ARD_KEY_W-1:0] head_data,
    output wire                  ovr_valid,
    output wire [`ARD_SEQ_W-1:0] ovr_seq
);

  localparam KEY_W = `ARD_KEY_W;
  localparam DEPTH = `ARD_KEY_FIFO_DEPTH;
  localparam ADDR_W = $clog2(DEPTH);

  wire                  fifo_s_valid;
  wire                  fifo_s_ready;
  wire [     KEY_W-1:0] fifo_s_data;
  wire                  fifo_m_valid;
  // The occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      ADDR_W:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  pop;
  wire                  accept;
  wire                  direct;
  wire                  park;

  reg                   park_valid_reg;
  reg  [     KEY_W-1:0] park_key_reg;
  reg                   ovr_valid_reg;
  reg  [`ARD_SEQ_W-1:0] ovr_seq_reg;

  // Decide where an arriving key goes
  assign pop    = slot_here && fifo_m_valid;
  assign accept = !park_valid_reg && (fifo_s_ready || pop);
  assign direct = key_valid && accept && fifo_s_ready;
  assign park   = key_valid && accept && !fifo_s_ready;

  // A key that meets a full queue on its own pop edge still fits, but the FIFO
  // has no room until that edge has passed. It is parked for one cycle and
  // pushed next, when no other key can be accepted because the next pop is
  // two edges away.
  always @(posedge aclk) begin
    if (!aresetn) begin
      park_valid_reg <= 1'b0;
    end else begin
      park_valid_reg <= park;
    end
  end

  always @(posedge aclk) begin
    if (park) begin
      park_key_reg <= key_data;
    end
  end

  assign fifo_s_valid = park_valid_reg || direct;
  assign fifo_s_data  = park_valid_reg ? park_key_reg : key_data;

  ard_fifo #(
      .WIDTH (KEY_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk    (aclk),
      .aresetn(aresetn),
      .s_valid(fifo_s_valid),
      .s_ready(fifo_s_ready),
      .s_data (fifo_s_data),
      .m_valid(fifo_m_valid),
      .m_ready(pop),
      .m_data (head_data),
      .count  (fifo_count)
  );

  assign head_valid = fifo_m_valid;

  // Report a key that found no room
  always @(posedge aclk) begin
    if (!aresetn) begin
      ovr_valid_reg <= 1'b0;
    end else begin
      ovr_valid_reg <= key_valid && !accept;
    end
  end

  always @(posedge aclk) begin
    if (key_valid) begin
      ovr_seq_reg <= `ARD_KEY_PSEQ(key_data);
    end
  end

  assign ovr_valid = ovr_valid_reg;
  assign ovr_seq   = ovr_seq_reg;

endmodule
