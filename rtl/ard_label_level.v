// Label search level

`include "ard_defs.vh"

module ard_label_level #(
    parameter DEPTH    = 9,
    parameter ADDR_W   = 4,
    parameter NODE_W   = `ARD_LBL_NODE_W,
    parameter LEAF     = 0,
    parameter RESULT_W = 7
) (
    input wire clk,
    input wire aresetn,

    input wire              in_valid,
    input wire              in_bank,
    input wire [ADDR_W-1:0] in_node,

    input wire [`ARD_LINE_W-1:0] early_line,

    output reg                out_valid_reg,
    output reg                out_bank_reg,
    output reg [RESULT_W-1:0] out_result_reg,

    input  wire              host_en,
    input  wire              host_we,
    input  wire              host_bank,
    input  wire [ADDR_W-1:0] host_addr,
    input  wire [NODE_W-1:0] host_wdata,
    output wire [NODE_W-1:0] node_data,

    output wire [1:0] busy
);

  localparam BRANCH_W = 4;
  localparam LEAF_LSB = `ARD_LBL_NODE_W;
  localparam BOUNDS_LAST = `ARD_LBL_BOUNDS;
  localparam CHUNKS = 4;
  localparam CHUNK_W = 32;
  localparam TOP_CHUNK_W = `ARD_LINE_W - (CHUNKS - 1) * CHUNK_W;
  localparam FLAGS = `ARD_LBL_BOUNDS * CHUNKS;

  wire [1:0] packet_en;
  wire [1:0] host_bank_en;
  wire [NODE_W-1:0] bank_rdata[0:1];

  reg read_bank_reg;
  wire [NODE_W-1:0] node_next;
  reg [NODE_W-1:0] node_reg;
  wire [FLAGS-1:0] chunk_below;
  wire [FLAGS-1:0] chunk_equal;
  reg [FLAGS-1:0] chunk_below_reg;
  reg [FLAGS-1:0] chunk_equal_reg;
  reg [1:0] valid_reg;
  reg [1:0] bank_reg;

  wire [`ARD_LBL_BOUNDS-1:0] at_or_below;
  wire [BRANCH_W-1:0] branch;

  assign packet_en = {in_valid & in_bank, in_valid & ~in_bank};
  assign host_bank_en = {host_en & host_bank, host_en & ~host_bank};
  assign busy = packet_en;

  // Node RAM per bank
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      ard_ram_1rw #(
          .WIDTH (NODE_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (packet_en[bank] | host_bank_en[bank]),
          .we   (host_bank_en[bank] & host_we),
          .addr (packet_en[bank] ? in_node : host_addr),
          .wdata(host_wdata),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // Register the node of the bank read last cycle
  assign node_next = read_bank_reg ? bank_rdata[1] : bank_rdata[0];

  always @(posedge clk) begin
    read_bank_reg <= in_valid ? in_bank : host_bank;
    node_reg      <= node_next;
  end

  // Compare the boundaries chunk by chunk as the node leaves the RAM. A
  // whole 129-bit compare after the node register does not fit in the
  // cycle together with the count and the child index.
  genvar bound;
  genvar chunk;
  generate
    for (bound = 0; bound < `ARD_LBL_BOUNDS; bound = bound + 1) begin : g_bound_chunks
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
        localparam WIDTH = chunk == CHUNKS - 1 ? TOP_CHUNK_W : CHUNK_W;
        localparam LINE_LSB = chunk * CHUNK_W;
        localparam NODE_LSB = bound * `ARD_LINE_W + LINE_LSB;

        assign chunk_below[bound*CHUNKS+chunk] =
            node_next[NODE_LSB+:WIDTH] < early_line[LINE_LSB+:WIDTH];
        assign chunk_equal[bound*CHUNKS+chunk] =
            node_next[NODE_LSB+:WIDTH] == early_line[LINE_LSB+:WIDTH];
      end
    end
  endgenerate

  always @(posedge clk) begin
    chunk_below_reg <= chunk_below;
    chunk_equal_reg <= chunk_equal;
  end

  assign node_data = node_reg;

  // Carry valid and bank to the compare stage
  always @(posedge clk) begin
    if (!aresetn) begin
      valid_reg     <= 2'b00;
      bank_reg      <= 2'b00;
      out_valid_reg <= 1'b0;
      out_bank_reg  <= 1'b0;
    end else begin
      valid_reg     <= {valid_reg[0], in_valid};
      bank_reg      <= {bank_reg[0], in_bank};
      out_valid_reg <= valid_reg[1];
      out_bank_reg  <= bank_reg[1];
    end
  end

  // Join the chunks, the top chunk deciding first
  function join_chunks;
    input [CHUNKS-1:0] below;
    input [CHUNKS-1:0] equal;
    integer index;
    begin
      join_chunks = 1'b1;
      for (index = 0; index < CHUNKS; index = index + 1) begin
        join_chunks = below[index] | (equal[index] & join_chunks);
      end
    end
  endfunction

  generate
    for (bound = 0; bound < `ARD_LBL_BOUNDS; bound = bound + 1) begin : g_bound
      assign at_or_below[bound] = join_chunks(
          chunk_below_reg[bound*CHUNKS+:CHUNKS], chunk_equal_reg[bound*CHUNKS+:CHUNKS]
      );
    end
  endgenerate

  function [BRANCH_W-1:0] count_ones;
    input [`ARD_LBL_BOUNDS-1:0] bits;
    integer index;
    begin
      count_ones = {BRANCH_W{1'b0}};
      for (index = 0; index < `ARD_LBL_BOUNDS; index = index + 1) begin
        count_ones = count_ones + {{(BRANCH_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  assign branch = count_ones(at_or_below);

  generate
    if (LEAF) begin : g_leaf
      reg [RESULT_W-1:0] leaf;
      integer way;

      // Pick the leaf of the branch taken
      always @(*) begin
        leaf = node_reg[LEAF_LSB+BOUNDS_LAST*RESULT_W+:RESULT_W];
        for (way = 0; way < BOUNDS_LAST; way = way + 1) begin
          if (branch == way[BRANCH_W-1:0]) begin
            leaf = node_reg[LEAF_LSB+way*RESULT_W+:RESULT_W];
          end
        end
      end

      always @(posedge clk) begin
        out_result_reg <= valid_reg[1] ? leaf : {RESULT_W{1'b0}};
      end
    end else begin : g_child
      reg  [  ADDR_W-1:0] node_delay_reg;
      reg  [RESULT_W-1:0] base_reg;
      wire [RESULT_W-1:0] node_wide;

      function [RESULT_W-1:0] widen_branch;
        input [BRANCH_W-1:0] value;
        integer index;
        begin
          widen_branch = {RESULT_W{1'b0}};
          for (index = 0; index < BRANCH_W; index = index + 1) begin
            widen_branch[index] = value[index];
          end
        end
      endfunction

      assign node_wide = {{(RESULT_W - ADDR_W) {1'b0}}, node_delay_reg};

      // Form node times nine while the RAM is read
      always @(posedge clk) begin
        node_delay_reg <= in_node;
        base_reg       <= {node_wide[RESULT_W-4:0], 3'b000} + node_wide;
      end

      // Child index on the next level
      always @(posedge clk) begin
        out_result_reg <= base_reg + widen_branch(branch);
      end
    end
  endgenerate

endmodule
