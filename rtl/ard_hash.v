// Canonical flow key and bucket hash

`include "ard_defs.vh"

module ard_hash (
    input wire aclk,
    input wire aresetn,

    input wire                  op_valid,
    input wire [`ARD_OPB_W-1:0] op_data,
    input wire [          31:0] hash_salt0,
    input wire [          31:0] hash_salt1,

    output wire                       hop_valid,
    output wire [     `ARD_OPB_W-1:0] hop_data,
    output wire [   `ARD_CANON_W-1:0] hop_canon,
    output wire                       hop_dir,
    output wire [4*`ARD_FT_BKT_W-1:0] hop_index
);

  localparam LAT = `ARD_CLS_LAT;
  localparam OPB_W = `ARD_OPB_W;
  localparam CANON_W = `ARD_CANON_W;
  localparam BKT_W = `ARD_FT_BKT_W;
  localparam HASH_IN_W = 304;
  localparam CHUNKS = 8;
  localparam CHUNK_W = HASH_IN_W / CHUNKS;

  // Partial sums, folded sums, salted sums and indices take the last four stages
  localparam PART_STAGE = LAT - 3;

  // Reflected polynomials of CRC-32 and CRC-32C
  localparam [31:0] POLY_CRC32 = 32'hEDB88320;
  localparam [31:0] POLY_CRC32C = 32'h82F63B78;

  // Contribution of every key bit to the CRC register, with a zero start value
  function [32*HASH_IN_W-1:0] crc_columns;
    input [31:0] poly;
    integer key_bit;
    reg [31:0] column;
    begin
      crc_columns = 0;
      column = poly;
      for (key_bit = HASH_IN_W - 1; key_bit >= 0; key_bit = key_bit - 1) begin
        crc_columns[32*key_bit+:32] = column;
        column = (column >> 1) ^ (column[0] ? poly : 32'd0);
      end
    end
  endfunction

  // Start value run through an all-zero key, then the final inversion
  function [31:0] crc_constant;
    input [31:0] poly;
    integer key_bit;
    reg [31:0] state;
    begin
      state = 32'hFFFFFFFF;
      for (key_bit = 0; key_bit < HASH_IN_W; key_bit = key_bit + 1) begin
        state = (state >> 1) ^ (state[0] ? poly : 32'd0);
      end
      crc_constant = ~state;
    end
  endfunction

  localparam [32*HASH_IN_W-1:0] COLUMNS_CRC32 = crc_columns(POLY_CRC32);
  localparam [32*HASH_IN_W-1:0] COLUMNS_CRC32C = crc_columns(POLY_CRC32C);
  localparam [31:0] CONSTANT_CRC32 = crc_constant(POLY_CRC32);
  localparam [31:0] CONSTANT_CRC32C = crc_constant(POLY_CRC32C);

  // Key fields of the operation, of which only the five-tuple is read here
  // verilator lint_off UNUSEDSIGNAL
  wire [`ARD_KEY_W-1:0] key;
  // verilator lint_on UNUSEDSIGNAL
  wire                  family;
  wire [         127:0] src_addr;
  wire [         127:0] dst_addr;
  wire [          15:0] src_port;
  wire [          15:0] dst_port;
  wire [           7:0] proto;
  wire [           7:0] icmp_type;
  wire                  echo;
  wire [         143:0] endpoint_a;
  wire [         143:0] endpoint_b;
  wire                  side;
  wire [         143:0] endpoint_lo;
  wire [         143:0] endpoint_hi;
  wire [   CANON_W-1:0] canon;

  assign key = `ARD_OPB_KEY(op_data);
  assign family = `ARD_KEY_FAM(key);
  assign src_addr = `ARD_KEY_SRC(key);
  assign dst_addr = `ARD_KEY_DST(key);
  assign src_port = `ARD_KEY_SPORT(key);
  assign dst_port = `ARD_KEY_DPORT(key);
  assign proto = `ARD_KEY_PROTO(key);
  assign icmp_type = dst_port[15:8];

  // Echo messages carry their identifier on both sides
  assign echo = (proto == `ARD_PROTO_ICMP && !family && (icmp_type == 8'd8 || icmp_type == 8'd0)) ||
      (proto == `ARD_PROTO_ICMPV6 && family && (icmp_type == 8'd128 || icmp_type == 8'd129));

  // Order the endpoints, lower first
  assign endpoint_a = {src_addr, src_port};
  assign endpoint_b = {dst_addr, echo ? src_port : dst_port};
  assign side = endpoint_a > endpoint_b;
  assign endpoint_lo = side ? endpoint_b : endpoint_a;
  assign endpoint_hi = side ? endpoint_a : endpoint_b;
  assign canon = {
    proto, endpoint_hi[15:0], endpoint_lo[15:0], endpoint_hi[143:16], endpoint_lo[143:16], family
  };

  // Delay lines
  reg                   valid_reg[1:LAT];
  reg     [  OPB_W-1:0] op_reg   [1:LAT];
  reg     [CANON_W-1:0] canon_reg[1:LAT];
  reg                   side_reg [1:LAT];

  integer               stage;

  always @(posedge aclk) begin
    if (!aresetn) begin
      for (stage = 1; stage <= LAT; stage = stage + 1) begin
        valid_reg[stage] <= 1'b0;
      end
    end else begin
      valid_reg[1] <= op_valid;
      for (stage = 2; stage <= LAT; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1];
      end
    end
  end

  always @(posedge aclk) begin
    op_reg[1]    <= op_data;
    canon_reg[1] <= canon;
    side_reg[1]  <= side;
    for (stage = 2; stage <= LAT; stage = stage + 1) begin
      op_reg[stage]    <= op_reg[stage-1];
      canon_reg[stage] <= canon_reg[stage-1];
      side_reg[stage]  <= side_reg[stage-1];
    end
  end

  // Partial sums of both hashes over key chunks
  wire    [HASH_IN_W-1:0] hash_in;
  reg     [32*CHUNKS-1:0] part_crc32;
  reg     [32*CHUNKS-1:0] part_crc32c;
  reg     [32*CHUNKS-1:0] part_crc32_reg;
  reg     [32*CHUNKS-1:0] part_crc32c_reg;

  integer                 chunk;
  integer                 bit_index;

  assign hash_in = {{(HASH_IN_W - CANON_W) {1'b0}}, canon_reg[PART_STAGE-1]};

  always @* begin
    part_crc32  = {(32 * CHUNKS) {1'b0}};
    part_crc32c = {(32 * CHUNKS) {1'b0}};
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      for (
          bit_index = chunk * CHUNK_W; bit_index < (chunk + 1) * CHUNK_W; bit_index = bit_index + 1
      ) begin
        if (hash_in[bit_index]) begin
          part_crc32[32*chunk+:32]  = part_crc32[32*chunk+:32] ^ COLUMNS_CRC32[32*bit_index+:32];
          part_crc32c[32*chunk+:32] = part_crc32c[32*chunk+:32] ^ COLUMNS_CRC32C[32*bit_index+:32];
        end
      end
    end
  end

  always @(posedge aclk) begin
    part_crc32_reg  <= part_crc32;
    part_crc32c_reg <= part_crc32c;
  end

  // Fold the partial sums
  reg [31:0] crc32_sum;
  reg [31:0] crc32c_sum;
  reg [31:0] crc32_reg;
  reg [31:0] crc32c_reg;

  always @* begin
    crc32_sum  = CONSTANT_CRC32;
    crc32c_sum = CONSTANT_CRC32C;
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      crc32_sum  = crc32_sum ^ part_crc32_reg[32*chunk+:32];
      crc32c_sum = crc32c_sum ^ part_crc32c_reg[32*chunk+:32];
    end
  end

  always @(posedge aclk) begin
    crc32_reg  <= crc32_sum;
    crc32c_reg <= crc32c_sum;
  end

  // Add the salts, keeping the two index fields of each sum
  // verilator lint_off UNUSEDSIGNAL
  wire [31:0] mix0;
  wire [31:0] mix1;
  // verilator lint_on UNUSEDSIGNAL
  reg  [19:0] mix0_reg;
  reg  [19:0] mix1_reg;

  assign mix0 = crc32_reg + hash_salt0;
  assign mix1 = crc32c_reg + hash_salt1;

  always @(posedge aclk) begin
    mix0_reg <= {mix0[25:16], mix0[9:0]};
    mix1_reg <= {mix1[25:16], mix1[9:0]};
  end

  // Pick the bucket indices, or the scanner index in every table
  wire [`ARD_OP_W-1:0] last_kind;
  wire [    BKT_W-1:0] scan_bucket;
  reg  [  4*BKT_W-1:0] index_reg;

  assign last_kind   = `ARD_OPB_KIND(op_reg[LAT-1]);
  assign scan_bucket = `ARD_OPB_SCAN(op_reg[LAT-1]);

  always @(posedge aclk) begin
    if (last_kind == `ARD_OP_SCAN) begin
      index_reg <= {4{scan_bucket}};
    end else begin
      index_reg <= {mix1_reg, mix0_reg};
    end
  end

  assign hop_valid = valid_reg[LAT];
  assign hop_data  = op_reg[LAT];
  assign hop_canon = canon_reg[LAT];
  assign hop_dir   = side_reg[LAT];
  assign hop_index = index_reg;

endmodule
