// Host table window

`include "ard_defs.vh"

module ard_ctl_tbl #(
    // Entries per table in this build
    parameter LBL_L1_DEPTH    = `ARD_LBL_L1_NODES,
    parameter LBL_L2_DEPTH    = `ARD_LBL_L2_NODES,
    parameter LBL_L3_DEPTH    = `ARD_LBL_L3_NODES,
    parameter LBL_L4_DEPTH    = `ARD_LBL_L4_NODES,
    parameter RFC_PORT_DEPTH  = `ARD_PH0_PORT_DEPTH,
    parameter RFC_PROTO_DEPTH = `ARD_PH0_PROTO_DEPTH,
    parameter RFC_T1_DEPTH    = `ARD_T1_DEPTH,
    parameter RFC_T2_DEPTH    = `ARD_T2_DEPTH,
    parameter RFC_T3_DEPTH    = `ARD_T3_DEPTH
) (
    input wire aclk,
    input wire aresetn,

    input  wire        wr_en,
    input  wire [ 9:0] wr_word,
    input  wire [31:0] wr_data,
    output wire        wr_done,
    output wire        wr_error,

    input  wire [ 9:0] rd_word,
    output reg  [31:0] rd_data,

    input  wire active_epoch,
    input  wire commit_pending,
    output wire busy,

    output reg                        tbl_req,
    output reg                        tbl_we,
    output reg                        tbl_bank,
    output reg  [     `ARD_TBL_W-1:0] tbl_id,
    output reg  [`ARD_TBL_ADDR_W-1:0] tbl_addr,
    output wire [`ARD_TBL_DATA_W-1:0] tbl_wdata,
    input  wire                       lbl_tbl_ack,
    input  wire [`ARD_TBL_DATA_W-1:0] lbl_tbl_rdata,
    input  wire                       rfc_tbl_ack,
    input  wire [`ARD_TBL_DATA_W-1:0] rfc_tbl_rdata
);

  // Word addresses (byte offset / 4)
  localparam [9:0] WORD_SEL = 10'h020;
  localparam [9:0] WORD_ADDR = 10'h021;
  localparam [9:0] WORD_COUNT = 10'h022;
  localparam [9:0] WORD_CMD = 10'h023;
  localparam [9:0] WORD_DATA = 10'h040;

  // TBL_SEL fields
  localparam SEL_TABLE_LSB = 0;
  localparam SEL_BANK_BIT = 8;

  localparam STAGE_WORDS = 64;
  localparam STAGE_W = 32 * STAGE_WORDS;
  localparam COUNT_W = 18;
  localparam RANGE_W = COUNT_W + 1;
  localparam [31:0] CMD_WRITE = 32'd1;
  localparam [31:0] CMD_READ = 32'd2;
  localparam [`ARD_TBL_W-1:0] LAST_TABLE = `ARD_T_BANKREG;

  // Table depths as range values
  localparam [RANGE_W-1:0] DEPTH_L1 = LBL_L1_DEPTH[RANGE_W-1:0];
  localparam [RANGE_W-1:0] DEPTH_L2 = LBL_L2_DEPTH[RANGE_W-1:0];
  localparam [RANGE_W-1:0] DEPTH_L3 = LBL_L3_DEPTH[RANGE_W-1:0];
  localparam [RANGE_W-1:0] DEPTH_L4 = LBL_L4_DEPTH[RANGE_W-1:0];
  localparam [RANGE_W-1:0] DEPTH_PORT = RFC_PORT_DEPTH[RANGE_W-1:0];
  localparam [RANGE_W-1:0] DEPTH_PROTO = RFC_PROTO_DEPTH[RANGE_W-1:0];
  localparam [RANGE_W-1:0] DEPTH_T1 = RFC_T1_DEPTH[RANGE_W-1:0];
  localparam [RANGE_W-1:0] DEPTH_T2 = RFC_T2_DEPTH[RANGE_W-1:0];
  localparam [RANGE_W-1:0] DEPTH_T3 = RFC_T3_DEPTH[RANGE_W-1:0];
  localparam [RANGE_W-1:0] DEPTH_BANKREG = 4;

  // Window registers
  reg  [     `ARD_TBL_W-1:0] sel_table_reg;
  reg                        sel_bank_reg;
  reg  [`ARD_TBL_ADDR_W-1:0] addr_reg;
  reg  [        COUNT_W-1:0] count_reg;
  reg  [        STAGE_W-1:0] stage_reg;

  // Fill engine
  reg                        busy_reg;
  reg  [        COUNT_W-1:0] remaining_reg;
  wire                       ack;
  wire [`ARD_TBL_DATA_W-1:0] ack_rdata;

  // Command checks
  wire [        COUNT_W-1:0] count_used;
  wire [        RANGE_W-1:0] range_end;
  reg  [        RANGE_W-1:0] table_depth;
  wire                       table_ok;
  wire                       write_ok;
  wire                       read_ok;
  wire                       cmd_write;
  wire                       cmd_read;
  wire                       cmd_refused;
  wire                       wr_take;
  wire                       data_write;
  wire [                5:0] data_index;

  // Entries per table
  always @(*) begin
    case (sel_table_reg)
      `ARD_T_LBL_SRC1, `ARD_T_LBL_DST1: table_depth = DEPTH_L1;
      `ARD_T_LBL_SRC2, `ARD_T_LBL_DST2: table_depth = DEPTH_L2;
      `ARD_T_LBL_SRC3, `ARD_T_LBL_DST3: table_depth = DEPTH_L3;
      `ARD_T_LBL_SRC4, `ARD_T_LBL_DST4: table_depth = DEPTH_L4;
      `ARD_T_PH0_SPORT, `ARD_T_PH0_DPORT: table_depth = DEPTH_PORT;
      `ARD_T_PH0_PROTO: table_depth = DEPTH_PROTO;
      `ARD_T_PH1: table_depth = DEPTH_T1;
      `ARD_T_PH2: table_depth = DEPTH_T2;
      `ARD_T_PH3: table_depth = DEPTH_T3;
      `ARD_T_BANKREG: table_depth = DEPTH_BANKREG;
      default: table_depth = {RANGE_W{1'b0}};
    endcase
  end

  // Check a command against the window registers
  assign count_used = count_reg == {COUNT_W{1'b0}} ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : count_reg;
  assign range_end = {{(RANGE_W - `ARD_TBL_ADDR_W) {1'b0}}, addr_reg} + {1'b0, count_used};
  assign table_ok = sel_table_reg <= LAST_TABLE;
  assign write_ok = table_ok && sel_bank_reg != active_epoch && !commit_pending &&
      range_end <= table_depth;
  assign read_ok = table_ok && {{(RANGE_W - `ARD_TBL_ADDR_W) {1'b0}}, addr_reg} < table_depth;

  // Hold every window write while a command runs
  assign wr_take = wr_en && !busy_reg;
  assign cmd_write = wr_take && wr_word == WORD_CMD && wr_data == CMD_WRITE && write_ok;
  assign cmd_read = wr_take && wr_word == WORD_CMD && wr_data == CMD_READ && read_ok;
  assign cmd_refused = wr_take && wr_word == WORD_CMD && !cmd_write && !cmd_read;
  assign wr_done = wr_take;
  assign wr_error = cmd_refused;

  assign data_write = wr_take && wr_word[9:6] == WORD_DATA[9:6];
  assign data_index = wr_word[5:0];

  // Update window registers
  always @(posedge aclk) begin
    if (!aresetn) begin
      sel_table_reg <= `ARD_T_LBL_SRC1;
      sel_bank_reg  <= 1'b0;
      addr_reg      <= {`ARD_TBL_ADDR_W{1'b0}};
      count_reg     <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (wr_take) begin
      case (wr_word)
        WORD_SEL: begin
          sel_table_reg <= wr_data[SEL_TABLE_LSB+:`ARD_TBL_W];
          sel_bank_reg  <= wr_data[SEL_BANK_BIT];
        end
        WORD_ADDR: addr_reg <= wr_data[`ARD_TBL_ADDR_W-1:0];
        WORD_COUNT: count_reg <= wr_data[COUNT_W-1:0];
        default: ;
      endcase
    end
  end

  // Load staging words from the host or a read command
  integer word;
  always @(posedge aclk) begin
    if (!aresetn) begin
      stage_reg <= {STAGE_W{1'b0}};
    end else if (tbl_req && ack && !tbl_we) begin
      stage_reg <= {{(STAGE_W - `ARD_TBL_DATA_W) {1'b0}}, ack_rdata};
    end else if (data_write) begin
      for (word = 0; word < STAGE_WORDS; word = word + 1) begin
        if (data_index == word[5:0]) begin
          stage_reg[32*word+:32] <= wr_data;
        end
      end
    end
  end

  // Send one entry per request, in address order
  assign ack = tbl_id < `ARD_T_PH0_SPORT ? lbl_tbl_ack : rfc_tbl_ack;
  assign ack_rdata = tbl_id < `ARD_T_PH0_SPORT ? lbl_tbl_rdata : rfc_tbl_rdata;
  assign tbl_wdata = stage_reg[`ARD_TBL_DATA_W-1:0];
  assign busy = busy_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      busy_reg      <= 1'b0;
      tbl_req       <= 1'b0;
      tbl_we        <= 1'b0;
      tbl_bank      <= 1'b0;
      tbl_id        <= `ARD_T_LBL_SRC1;
      tbl_addr      <= {`ARD_TBL_ADDR_W{1'b0}};
      remaining_reg <= {COUNT_W{1'b0}};
    end else if (cmd_write || cmd_read) begin
      busy_reg      <= 1'b1;
      tbl_req       <= 1'b1;
      tbl_we        <= cmd_write;
      tbl_bank      <= sel_bank_reg;
      tbl_id        <= sel_table_reg;
      tbl_addr      <= addr_reg;
      remaining_reg <= count_used;
    end else if (tbl_req && ack) begin
      if (!tbl_we || remaining_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
        busy_reg <= 1'b0;
        tbl_req  <= 1'b0;
      end
      tbl_addr      <= tbl_addr + 1'b1;
      remaining_reg <= remaining_reg - 1'b1;
    end
  end

  // Register read back
  always @(*) begin
    rd_data = 32'd0;
    case (rd_word)
      WORD_SEL: begin
        rd_data[SEL_TABLE_LSB+:`ARD_TBL_W] = sel_table_reg;
        rd_data[SEL_BANK_BIT] = sel_bank_reg;
      end
      WORD_ADDR:  rd_data = {{(32 - `ARD_TBL_ADDR_W) {1'b0}}, addr_reg};
      WORD_COUNT: rd_data = {{(32 - COUNT_W) {1'b0}}, count_reg};
      default: begin
        if (rd_word[9:6] == WORD_DATA[9:6]) begin
          rd_data = stage_reg[32*rd_word[5:0]+:32];
        end
      end
    endcase
  end

endmodule
