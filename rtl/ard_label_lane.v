// Label search lane

`include "ard_defs.vh"

module ard_label_lane #(
    parameter L1_DEPTH  = `ARD_LBL_L1_NODES,
    parameter L2_DEPTH  = `ARD_LBL_L2_NODES,
    parameter L3_DEPTH  = `ARD_LBL_L3_NODES,
    parameter L4_DEPTH  = `ARD_LBL_L4_NODES,
    parameter L1_ADDR_W = 1,
    parameter L2_ADDR_W = 4,
    parameter L3_ADDR_W = 7,
    parameter L4_ADDR_W = 10
) (
    input wire clk,
    input wire aresetn,

    input wire                   op_packet,
    input wire                   op_bank,
    input wire [`ARD_LINE_W-1:0] op_line,

    output wire                       result_valid,
    output wire [`ARD_LBL_LEAF_W-1:0] result_leaf,

    input  wire [     `ARD_LBL_LEVELS-1:0] host_en,
    input  wire                            host_we,
    input  wire                            host_bank,
    input  wire [           L4_ADDR_W-1:0] host_addr,
    input  wire [`ARD_LBL_LEAF_NODE_W-1:0] host_wdata,
    output wire [     `ARD_LBL_NODE_W-1:0] l1_data,
    output wire [     `ARD_LBL_NODE_W-1:0] l2_data,
    output wire [     `ARD_LBL_NODE_W-1:0] l3_data,
    output wire [`ARD_LBL_LEAF_NODE_W-1:0] l4_data,

    output wire [2*`ARD_LBL_LEVELS-1:0] busy
);

  // Line taps at each level's compare stage, read a cycle early
  localparam LINE_STAGES = 12;
  localparam L1_TAP = 2;
  localparam L2_TAP = 5;
  localparam L3_TAP = 8;
  localparam L4_TAP = 11;

  reg valid_reg;
  reg bank_reg;
  reg [`ARD_LINE_W-1:0] line_reg[0:LINE_STAGES-1];

  wire l2_valid;
  wire l2_bank;
  wire [L2_ADDR_W-1:0] l2_node;
  wire l3_valid;
  wire l3_bank;
  wire [L3_ADDR_W-1:0] l3_node;
  wire l4_valid;
  wire l4_bank;
  wire [L4_ADDR_W-1:0] l4_node;

  // The last level passes no bank on
  /* verilator lint_off UNUSEDSIGNAL */
  wire result_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the operation into the lane
  always @(posedge clk) begin
    if (!aresetn) begin
      valid_reg <= 1'b0;
      bank_reg  <= 1'b0;
    end else begin
      valid_reg <= op_packet;
      bank_reg  <= op_bank;
    end
  end

  // Carry the line along the levels
  integer stage;
  always @(posedge clk) begin
    line_reg[0] <= op_line;
    for (stage = 1; stage < LINE_STAGES; stage = stage + 1) begin
      line_reg[stage] <= line_reg[stage-1];
    end
  end

  ard_label_level #(
      .DEPTH   (L1_DEPTH),
      .ADDR_W  (L1_ADDR_W),
      .NODE_W  (`ARD_LBL_NODE_W),
      .LEAF    (0),
      .RESULT_W(L2_ADDR_W)
  ) u_level1 (
      .clk           (clk),
      .aresetn       (aresetn),
      .in_valid      (valid_reg),
      .in_bank       (bank_reg),
      .in_node       ({L1_ADDR_W{1'b0}}),
      .early_line    (line_reg[L1_TAP-1]),
      .out_valid_reg (l2_valid),
      .out_bank_reg  (l2_bank),
      .out_result_reg(l2_node),
      .host_en       (host_en[0]),
      .host_we       (host_we),
      .host_bank     (host_bank),
      .host_addr     (host_addr[L1_ADDR_W-1:0]),
      .host_wdata    (host_wdata[`ARD_LBL_NODE_W-1:0]),
      .node_data     (l1_data),
      .busy          (busy[1:0])
  );

  ard_label_level #(
      .DEPTH   (L2_DEPTH),
      .ADDR_W  (L2_ADDR_W),
      .NODE_W  (`ARD_LBL_NODE_W),
      .LEAF    (0),
      .RESULT_W(L3_ADDR_W)
  ) u_level2 (
      .clk           (clk),
      .aresetn       (aresetn),
      .in_valid      (l2_valid),
      .in_bank       (l2_bank),
      .in_node       (l2_node),
      .early_line    (line_reg[L2_TAP-1]),
      .out_valid_reg (l3_valid),
      .out_bank_reg  (l3_bank),
      .out_result_reg(l3_node),
      .host_en       (host_en[1]),
      .host_we       (host_we),
      .host_bank     (host_bank),
      .host_addr     (host_addr[L2_ADDR_W-1:0]),
      .host_wdata    (host_wdata[`ARD_LBL_NODE_W-1:0]),
      .node_data     (l2_data),
      .busy          (busy[3:2])
  );

  ard_label_level #(
      .DEPTH   (L3_DEPTH),
      .ADDR_W  (L3_ADDR_W),
      .NODE_W  (`ARD_LBL_NODE_W),
      .LEAF    (0),
      .RESULT_W(L4_ADDR_W)
  ) u_level3 (
      .clk           (clk),
      .aresetn       (aresetn),
      .in_valid      (l3_valid),
      .in_bank       (l3_bank),
      .in_node       (l3_node),
      .early_line    (line_reg[L3_TAP-1]),
      .out_valid_reg (l4_valid),
      .out_bank_reg  (l4_bank),
      .out_result_reg(l4_node),
      .host_en       (host_en[2]),
      .host_we       (host_we),
      .host_bank     (host_bank),
      .host_addr     (host_addr[L3_ADDR_W-1:0]),
      .host_wdata    (host_wdata[`ARD_LBL_NODE_W-1:0]),
      .node_data     (l3_data),
      .busy          (busy[5:4])
  );

  ard_label_level #(
      .DEPTH   (L4_DEPTH),
      .ADDR_W  (L4_ADDR_W),
      .NODE_W  (`ARD_LBL_LEAF_NODE_W),
      .LEAF    (1),
      .RESULT_W(`ARD_LBL_LEAF_W)
  ) u_level4 (
      .clk           (clk),
      .aresetn       (aresetn),
      .in_valid      (l4_valid),
      .in_bank       (l4_bank),
      .in_node       (l4_node),
      .early_line    (line_reg[L4_TAP-1]),
      .out_valid_reg (result_valid),
      .out_bank_reg  (result_bank),
      .out_result_reg(result_leaf),
      .host_en       (host_en[3]),
      .host_we       (host_we),
      .host_bank     (host_bank),
      .host_addr     (host_addr),
      .host_wdata    (host_wdata),
      .node_data     (l4_data),
      .busy          (busy[7:6])
  );

endmodule
