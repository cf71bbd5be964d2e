// Address label search

`include "ard_defs.vh"

module ard_label #(
    parameter L1_DEPTH = `ARD_LBL_L1_NODES,
    parameter L2_DEPTH = `ARD_LBL_L2_NODES,
    parameter L3_DEPTH = `ARD_LBL_L3_NODES,
    parameter L4_DEPTH = `ARD_LBL_L4_NODES
) (
    input wire aclk,
    input wire aresetn,

    input wire op_valid,
    // The unit reads the kind, the epoch and the two addresses
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`ARD_OPB_W-1:0] op_data,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire                            tbl_req,
    input  wire                            tbl_we,
    input  wire                            tbl_bank,
    input  wire [          `ARD_TBL_W-1:0] tbl_id,
    input  wire [     `ARD_TBL_ADDR_W-1:0] tbl_addr,
    input  wire [`ARD_LBL_LEAF_NODE_W-1:0] tbl_wdata,
    output wire                            tbl_ack,
    output wire [     `ARD_TBL_DATA_W-1:0] tbl_rdata,

    output reg                    lbl_valid,
    output reg [`ARD_LABEL_W-1:0] src_label,
    output reg                    src_uncovered,
    output reg [`ARD_LABEL_W-1:0] dst_label,
    output reg                    dst_uncovered
);

  localparam L1_ADDR_W = L1_DEPTH > 1 ? $clog2(L1_DEPTH) : 1;
  localparam L2_ADDR_W = $clog2(L2_DEPTH);
  localparam L3_ADDR_W = $clog2(L3_DEPTH);
  localparam L4_ADDR_W = $clog2(L4_DEPTH);

  localparam LANES = 2;
  localparam LEVEL_W = 2;
  localparam NODE_W = `ARD_LBL_NODE_W;
  localparam LEAF_NODE_W = `ARD_LBL_LEAF_NODE_W;

  // Host port states
  localparam [1:0] HOST_IDLE = 2'd0;
  localparam [1:0] HOST_WAIT = 2'd1;
  localparam [1:0] HOST_ACK = 2'd2;

  // Only the family and the two addresses of the key are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ARD_KEY_W-1:0] key;
  /* verilator lint_on UNUSEDSIGNAL */
  wire op_packet;
  wire op_bank;

  wire [LANES-1:0] lane_valid;
  wire [`ARD_LBL_LEAF_W-1:0] lane_leaf[0:LANES-1];
  wire [NODE_W-1:0] lane_l1_data[0:LANES-1];
  wire [NODE_W-1:0] lane_l2_data[0:LANES-1];
  wire [NODE_W-1:0] lane_l3_data[0:LANES-1];
  wire [LEAF_NODE_W-1:0] lane_l4_data[0:LANES-1];
  wire [2*`ARD_LBL_LEVELS-1:0] lane_busy[0:LANES-1];
  wire [`ARD_LBL_LEVELS-1:0] lane_host_en[0:LANES-1];

  reg [1:0] host_state_reg;
  reg [1:0] host_state_next;
  reg host_lane_reg;
  reg [LEVEL_W-1:0] host_level_reg;
  reg [1:0] host_read_reg;

  wire host_own;
  wire host_lane;
  wire [LEVEL_W-1:0] host_level;
  wire host_in_range;
  wire [1:0] host_level_busy;
  wire host_conflict;
  wire host_grant;
  wire host_access;
  reg [LEAF_NODE_W-1:0] host_node;

  assign key = `ARD_OPB_KEY(op_data);
  assign op_packet = op_valid && `ARD_OPB_KIND(op_data) == `ARD_OP_PKT;
  assign op_bank = `ARD_OPB_EPOCH(op_data);

  // Source and destination lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [`ARD_LINE_W-1:0] line;

      if (lane == 0) begin : g_src
        assign line = {`ARD_KEY_FAM(key), `ARD_KEY_SRC(key)};
      end else begin : g_dst
        assign line = {`ARD_KEY_FAM(key), `ARD_KEY_DST(key)};
      end

      assign lane_host_en[lane] = {`ARD_LBL_LEVELS{host_access && host_lane == lane}} &
          ({{(`ARD_LBL_LEVELS - 1) {1'b0}}, 1'b1} << host_level);

      ard_label_lane #(
          .L1_DEPTH (L1_DEPTH),
          .L2_DEPTH (L2_DEPTH),
          .L3_DEPTH (L3_DEPTH),
          .L4_DEPTH (L4_DEPTH),
          .L1_ADDR_W(L1_ADDR_W),
          .L2_ADDR_W(L2_ADDR_W),
          .L3_ADDR_W(L3_ADDR_W),
          .L4_ADDR_W(L4_ADDR_W)
      ) u_lane (
          .clk         (aclk),
          .aresetn     (aresetn),
          .op_packet   (op_packet),
          .op_bank     (op_bank),
          .op_line     (line),
          .result_valid(lane_valid[lane]),
          .result_leaf (lane_leaf[lane]),
          .host_en     (lane_host_en[lane]),
          .host_we     (tbl_we),
          .host_bank   (tbl_bank),
          .host_addr   (tbl_addr[L4_ADDR_W-1:0]),
          .host_wdata  (tbl_wdata),
          .l1_data     (lane_l1_data[lane]),
          .l2_data     (lane_l2_data[lane]),
          .l3_data     (lane_l3_data[lane]),
          .l4_data     (lane_l4_data[lane]),
          .busy        (lane_busy[lane])
      );
    end
  endgenerate

  // Output stage
  always @(posedge aclk) begin
    if (!aresetn) begin
      lbl_valid <= 1'b0;
    end else begin
      lbl_valid <= lane_valid[0] & lane_valid[1];
    end
  end

  always @(posedge aclk) begin
    src_uncovered <= lane_leaf[0][`ARD_LABEL_W];
    src_label     <= lane_leaf[0][`ARD_LABEL_W-1:0];
    dst_uncovered <= lane_leaf[1][`ARD_LABEL_W];
    dst_label     <= lane_leaf[1][`ARD_LABEL_W-1:0];
  end

  // Decode the table port request. The ids of each lane start on a multiple
  // of four, so the low bits give the level.
  assign host_own   = tbl_id <= `ARD_T_LBL_DST4;
  assign host_lane  = tbl_id >= `ARD_T_LBL_DST1;
  assign host_level = tbl_id[LEVEL_W-1:0];

  // Node counts at the width of the table port
  localparam [`ARD_TBL_ADDR_W-1:0] L1_LIMIT = L1_DEPTH[`ARD_TBL_ADDR_W-1:0];
  localparam [`ARD_TBL_ADDR_W-1:0] L2_LIMIT = L2_DEPTH[`ARD_TBL_ADDR_W-1:0];
  localparam [`ARD_TBL_ADDR_W-1:0] L3_LIMIT = L3_DEPTH[`ARD_TBL_ADDR_W-1:0];
  localparam [`ARD_TBL_ADDR_W-1:0] L4_LIMIT = L4_DEPTH[`ARD_TBL_ADDR_W-1:0];

  function in_range;
    input [LEVEL_W-1:0] level;
    input [`ARD_TBL_ADDR_W-1:0] addr;
    begin
      case (level)
        2'd0: in_range = addr < L1_LIMIT;
        2'd1: in_range = addr < L2_LIMIT;
        2'd2: in_range = addr < L3_LIMIT;
        default: in_range = addr < L4_LIMIT;
      endcase
    end
  endfunction

  assign host_in_range = in_range(host_level, tbl_addr);

  // A write needs its own bank free, a read the whole level because the
  // level's node register returns the data.
  assign host_level_busy = lane_busy[host_lane][2*host_level+:2];
  assign host_conflict = tbl_we ? host_level_busy[tbl_bank] : |host_level_busy;

  assign host_grant = aresetn && host_state_reg == HOST_IDLE && tbl_req && host_own &&
      !(host_in_range && host_conflict);
  assign host_access = host_grant && host_in_range;

  always @(*) begin
    host_state_next = host_state_reg;
    case (host_state_reg)
      HOST_IDLE: if (host_grant) host_state_next = HOST_WAIT;
      HOST_WAIT: host_state_next = HOST_ACK;
      default:   host_state_next = HOST_IDLE;
    endcase
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      host_state_reg <= HOST_IDLE;
      host_read_reg  <= 2'b00;
    end else begin
      host_state_reg <= host_state_next;
      host_read_reg  <= {host_read_reg[0], host_access && !tbl_we};
    end
  end

  always @(posedge aclk) begin
    if (host_grant) begin
      host_lane_reg  <= host_lane;
      host_level_reg <= host_level;
    end
  end

  // Return read data from the node register of the level read
  always @(*) begin
    case (host_level_reg)
      2'd0: host_node = {{(LEAF_NODE_W - NODE_W) {1'b0}}, lane_l1_data[host_lane_reg]};
      2'd1: host_node = {{(LEAF_NODE_W - NODE_W) {1'b0}}, lane_l2_data[host_lane_reg]};
      2'd2: host_node = {{(LEAF_NODE_W - NODE_W) {1'b0}}, lane_l3_data[host_lane_reg]};
      default: host_node = lane_l4_data[host_lane_reg];
    endcase
  end

  assign tbl_ack = host_state_reg == HOST_ACK;
  assign tbl_rdata = {
    {(`ARD_TBL_DATA_W - LEAF_NODE_W) {1'b0}}, host_read_reg[1] ? host_node : {LEAF_NODE_W{1'b0}}
  };

endmodule
