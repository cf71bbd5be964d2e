// Delay line and verdict ring of one port

`include "ard_defs.vh"

module ard_verdict_port #(
    parameter LEN_W = 32
) (
    input  wire                   aclk,
    input  wire                   aresetn,
    input  wire [`ARD_DATA_W-1:0] s_axis_tdata,
    input  wire [`ARD_KEEP_W-1:0] s_axis_tkeep,
    input  wire                   s_axis_tlast,
    input  wire                   s_axis_tuser,
    input  wire                   s_axis_tvalid,
    output wire [`ARD_DATA_W-1:0] m_axis_tdata,
    output wire [`ARD_KEEP_W-1:0] m_axis_tkeep,
    output wire                   m_axis_tlast,
    output wire                   m_axis_tuser,
    output wire                   m_axis_tvalid,
    input  wire                   vd_valid,
    input  wire [ `ARD_SEQ_W-1:0] vd_seq,
    input  wire [  `ARD_VD_W-1:0] vd_data,
    input  wire                   ovr_valid,
    input  wire [ `ARD_SEQ_W-1:0] ovr_seq,
    output wire                   exit_valid,
    output wire                   exit_first,
    output wire                   exit_last,
    output wire [  `ARD_VD_W-1:0] exit_verdict,
    output wire [ `ARD_SEQ_W-1:0] exit_seq,
    output wire [      LEN_W-1:0] exit_length,
    output wire                   stat_rx,
    output wire                   stat_fwd,
    output wire                   stat_drop,
    output wire                   stat_macerr
);

  localparam DATA_W = `ARD_DATA_W;
  localparam KEEP_W = `ARD_KEEP_W;
  localparam SEQ_W = `ARD_SEQ_W;
  localparam VD_W = `ARD_VD_W;
  localparam RING_DEPTH = `ARD_RING_DEPTH;
  localparam COUNT_W = $clog2(KEEP_W + 1);

  // Delay line word: valid, data, keep, last, user
  localparam LINE_W = DATA_W + KEEP_W + 3;
  localparam LINE_DEPTH = 128;
  localparam LINE_AW = 7;
  localparam LINE_VALID = 0;
  localparam LINE_DATA_LSB = 1;
  localparam LINE_KEEP_LSB = LINE_DATA_LSB + DATA_W;
  localparam LINE_LAST = LINE_KEEP_LSB + KEEP_W;
  localparam LINE_USER = LINE_LAST + 1;

  // A beat is read three edges before it is sampled at the output: the RAM
  // read, the beat register and the output register.
  localparam [LINE_AW-1:0] READ_LAG = `ARD_L - 3;

  // Verdict used for an overrun, and for a ring entry found empty
  localparam [VD_W-1:0] OVERRUN_WORD = {`ARD_ST_NONE, `ARD_RULE_NONE, `ARD_RSN_OVERRUN, 1'b0};

  reg     [        LINE_AW-1:0] wr_ptr_reg;
  reg     [        LINE_AW-1:0] warm_reg;
  reg                           read_live_reg;
  wire    [        LINE_AW-1:0] rd_ptr;
  wire    [         LINE_W-1:0] line_wr_data;
  wire    [         LINE_W-1:0] line_rd_data;

  reg                           beat_valid_reg;
  reg     [         DATA_W-1:0] beat_data_reg;
  reg     [         KEEP_W-1:0] beat_keep_reg;
  reg                           beat_last_reg;
  reg                           beat_user_reg;
  reg     [        COUNT_W-1:0] beat_count;

  reg                           out_beat_reg;
  reg                           out_pass_reg;
  reg                           out_first_reg;
  reg     [         DATA_W-1:0] out_data_reg;
  reg     [         KEEP_W-1:0] out_keep_reg;
  reg                           out_last_reg;
  reg                           out_user_reg;
  reg     [        COUNT_W-1:0] out_count_reg;
  reg                           in_packet_reg;
  reg     [          SEQ_W-1:0] next_seq_reg;
  reg     [          SEQ_W-1:0] exit_seq_reg;
  reg     [           VD_W-1:0] verdict_reg;
  reg     [          LEN_W-1:0] length_reg;
  wire    [          LEN_W-1:0] length_next;
  wire                          first;
  wire    [           VD_W-1:0] verdict_now;

  reg     [     RING_DEPTH-1:0] ring_valid_reg;
  wire    [RING_DEPTH*VD_W-1:0] ring_flat;
  wire    [           VD_W-1:0] ring_word;
  wire                          ring_hit;

  reg                           rx_in_packet_reg;
  reg                           stat_rx_reg;
  reg                           stat_fwd_reg;
  reg                           stat_drop_reg;
  reg                           stat_macerr_reg;

  integer                       bit_index;

  // Advance the write pointer and warm-up count
  always @(posedge aclk) begin
    if (!aresetn) begin
      wr_ptr_reg    <= {LINE_AW{1'b0}};
      warm_reg      <= {LINE_AW{1'b0}};
      read_live_reg <= 1'b0;
    end else begin
      wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (warm_reg != READ_LAG) begin
        warm_reg <= warm_reg + 1'b1;
      end
      read_live_reg <= warm_reg == READ_LAG;
    end
  end

  assign rd_ptr = wr_ptr_reg - READ_LAG;

  // Delay line RAM, idle in reset while the pointers are not yet known
  assign line_wr_data = {s_axis_tuser, s_axis_tlast, s_axis_tkeep, s_axis_tdata, s_axis_tvalid};

  ard_ram_1r1w #(
      .WIDTH (LINE_W),
      .DEPTH (LINE_DEPTH),
      .ADDR_W(LINE_AW)
  ) u_line (
      .clk    (aclk),
      .rd_en  (aresetn),
      .rd_addr(rd_ptr),
      .rd_data(line_rd_data),
      .wr_en  (aresetn),
      .wr_addr(wr_ptr_reg),
      .wr_data(line_wr_data)
  );

  // Register the beat read from the line
  always @(posedge aclk) begin
    if (!aresetn) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= read_live_reg && line_rd_data[LINE_VALID];
    end
  end

  always @(posedge aclk) begin
    beat_data_reg <= line_rd_data[LINE_DATA_LSB+:DATA_W];
    beat_keep_reg <= line_rd_data[LINE_KEEP_LSB+:KEEP_W];
    beat_last_reg <= line_rd_data[LINE_LAST];
    beat_user_reg <= line_rd_data[LINE_USER];
  end

  // Count the bytes of the beat
  always @(*) begin
    beat_count = {COUNT_W{1'b0}};
    for (bit_index = 0; bit_index < KEEP_W; bit_index = bit_index + 1) begin
      beat_count = beat_count + {{(COUNT_W - 1) {1'b0}}, beat_keep_reg[bit_index]};
    end
  end

  // Verdict ring
  generate
    genvar entry;
    for (entry = 0; entry < RING_DEPTH; entry = entry + 1) begin : g_ring
      localparam [SEQ_W-1:0] ENTRY_SEQ = entry;
      wire            vd_hit;
      wire            ovr_hit;
      reg  [VD_W-1:0] word_reg;

      assign vd_hit  = vd_valid && vd_seq == ENTRY_SEQ;
      assign ovr_hit = ovr_valid && ovr_seq == ENTRY_SEQ;

      always @(posedge aclk) begin
        if (vd_hit) begin
          word_reg <= vd_data;
        end else if (ovr_hit) begin
          word_reg <= OVERRUN_WORD;
        end
      end

      always @(posedge aclk) begin
        if (!aresetn) begin
          ring_valid_reg[entry] <= 1'b0;
        end else if (vd_hit || ovr_hit) begin
          ring_valid_reg[entry] <= 1'b1;
        end else if (first && next_seq_reg == ENTRY_SEQ) begin
          ring_valid_reg[entry] <= 1'b0;
        end
      end

      assign ring_flat[entry*VD_W+:VD_W] = word_reg;
    end
  endgenerate

  // Look up the verdict at a first beat
  assign first       = beat_valid_reg && !in_packet_reg;
  assign ring_word   = ring_flat[next_seq_reg*VD_W+:VD_W];
  assign ring_hit    = ring_valid_reg[next_seq_reg];
  assign verdict_now = !first ? verdict_reg : ring_hit ? ring_word : OVERRUN_WORD;

  // Output stage
  always @(posedge aclk) begin
    if (!aresetn) begin
      out_beat_reg  <= 1'b0;
      out_pass_reg  <= 1'b0;
      out_first_reg <= 1'b0;
      in_packet_reg <= 1'b0;
      next_seq_reg  <= {SEQ_W{1'b0}};
      stat_fwd_reg  <= 1'b0;
      stat_drop_reg <= 1'b0;
    end else begin
      out_beat_reg  <= beat_valid_reg;
      out_pass_reg  <= beat_valid_reg && verdict_now[`ARD_VD_FWD_LSB];
      out_first_reg <= first;
      if (beat_valid_reg) begin
        in_packet_reg <= !beat_last_reg;
      end
      if (first) begin
        next_seq_reg <= next_seq_reg + 1'b1;
      end
      stat_fwd_reg  <= first && verdict_now[`ARD_VD_FWD_LSB];
      stat_drop_reg <= first && !verdict_now[`ARD_VD_FWD_LSB];
    end
  end

  always @(posedge aclk) begin
    out_data_reg  <= beat_data_reg;
    out_keep_reg  <= beat_keep_reg;
    out_last_reg  <= beat_last_reg;
    out_user_reg  <= beat_user_reg;
    out_count_reg <= beat_count;
    verdict_reg   <= verdict_now;
    if (first) begin
      exit_seq_reg <= next_seq_reg;
    end
  end

  // Gate tlast with tvalid. The delay-line word is unknown until written,
  // and tlast must be known in every cycle after reset.
  assign m_axis_tdata = out_data_reg;
  assign m_axis_tkeep = out_keep_reg;
  assign m_axis_tlast = out_last_reg && m_axis_tvalid;
  assign m_axis_tuser = out_user_reg;
  assign m_axis_tvalid = out_pass_reg && aresetn;

  // Sum the packet length
  assign length_next = (out_first_reg ? {LEN_W{1'b0}} : length_reg) +
      {{(LEN_W - COUNT_W) {1'b0}}, out_count_reg};

  always @(posedge aclk) begin
    if (out_beat_reg) begin
      length_reg <= length_next;
    end
  end

  assign exit_valid   = out_beat_reg;
  assign exit_first   = out_first_reg;
  assign exit_last    = out_last_reg;
  assign exit_verdict = verdict_reg;
  assign exit_seq     = exit_seq_reg;
  assign exit_length  = length_next;

  // Count arrivals and MAC errors
  always @(posedge aclk) begin
    if (!aresetn) begin
      rx_in_packet_reg <= 1'b0;
      stat_rx_reg      <= 1'b0;
      stat_macerr_reg  <= 1'b0;
    end else begin
      if (s_axis_tvalid) begin
        rx_in_packet_reg <= !s_axis_tlast;
      end
      stat_rx_reg     <= s_axis_tvalid && !rx_in_packet_reg;
      stat_macerr_reg <= s_axis_tvalid && s_axis_tlast && s_axis_tuser;
    end
  end

  assign stat_rx     = stat_rx_reg;
  assign stat_fwd    = stat_fwd_reg;
  assign stat_drop   = stat_drop_reg;
  assign stat_macerr = stat_macerr_reg;

endmodule
