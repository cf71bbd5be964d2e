// Canonical key and bucket hash checker

`include "ard_defs.vh"
`include "sva/ard_since_reset.svh"

// The checker reads single fields of wide words, so unused bits are expected
// verilator lint_off UNUSEDSIGNAL

module ard_hash_chk (
    input logic                       aclk,
    input logic                       aresetn,
    input logic                       op_valid,
    input logic [     `ARD_OPB_W-1:0] op_data,
    input logic [               31:0] hash_salt0,
    input logic [               31:0] hash_salt1,
    input logic                       hop_valid,
    input logic [     `ARD_OPB_W-1:0] hop_data,
    input logic [   `ARD_CANON_W-1:0] hop_canon,
    input logic                       hop_dir,
    input logic [4*`ARD_FT_BKT_W-1:0] hop_index
);

  localparam int LAT = `ARD_CLS_LAT;
  localparam int BKT_W = `ARD_FT_BKT_W;
  localparam int CANON_W = `ARD_CANON_W;
  localparam int HASH_BYTES = 38;
  localparam logic [31:0] POLY_CRC32 = 32'hEDB88320;
  localparam logic [31:0] POLY_CRC32C = 32'h82F63B78;

  // Reference CRC, one byte and one bit at a time, lowest byte first
  function automatic logic [31:0] crc_bytes(input logic [8*HASH_BYTES-1:0] data,
                                            input logic [31:0] poly);
    logic [31:0] state;
    state = 32'hFFFFFFFF;
    for (int byte_index = 0; byte_index < HASH_BYTES; byte_index++) begin
      state = state ^ {24'd0, data[8*byte_index+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        state = state[0] ? (state >> 1) ^ poly : state >> 1;
      end
    end
    return ~state;
  endfunction

  // Expected canonical key and side of an operation's key
  logic [`ARD_KEY_W-1:0] key;
  logic [         127:0] src_addr;
  logic [         127:0] dst_addr;
  logic [          15:0] src_port;
  logic [          15:0] dst_port;
  logic [           7:0] proto;
  logic                  family;
  logic                  echo;
  logic [         143:0] endpoint_a;
  logic [         143:0] endpoint_b;
  logic                  expect_dir;
  logic [   CANON_W-1:0] expect_canon;

  assign key = `ARD_OPB_KEY(hop_data);
  assign src_addr = `ARD_KEY_SRC(key);
  assign dst_addr = `ARD_KEY_DST(key);
  assign src_port = `ARD_KEY_SPORT(key);
  assign dst_port = `ARD_KEY_DPORT(key);
  assign proto = `ARD_KEY_PROTO(key);
  assign family = `ARD_KEY_FAM(key);
  assign echo = (proto == `ARD_PROTO_ICMP && !family &&
                 (dst_port[15:8] == 8'd8 || dst_port[15:8] == 8'd0)) ||
      (proto == `ARD_PROTO_ICMPV6 && family &&
       (dst_port[15:8] == 8'd128 || dst_port[15:8] == 8'd129));
  assign endpoint_a = {src_addr, src_port};
  assign endpoint_b = {dst_addr, echo ? src_port : dst_port};
  assign expect_dir = endpoint_a > endpoint_b;
  assign expect_canon = expect_dir ?
      {proto, src_port, endpoint_b[15:0], src_addr, dst_addr, family} :
      {proto, endpoint_b[15:0], src_port, dst_addr, src_addr, family};

  // Take the salts in force at the salt stage, two edges before the output
  logic [31:0] salt0_late_reg;
  logic [31:0] salt0_used_reg;
  logic [31:0] salt1_late_reg;
  logic [31:0] salt1_used_reg;

  always_ff @(posedge aclk) begin
    salt0_late_reg <= hash_salt0;
    salt0_used_reg <= salt0_late_reg;
    salt1_late_reg <= hash_salt1;
    salt1_used_reg <= salt1_late_reg;
  end

  // Expected bucket indices
  logic [       31:0] mix0;
  logic [       31:0] mix1;
  logic [4*BKT_W-1:0] expect_index;
  logic [  BKT_W-1:0] scan_bucket;

  assign mix0 = crc_bytes(
      {{(8 * HASH_BYTES - CANON_W) {1'b0}}, hop_canon}, POLY_CRC32
  ) + salt0_used_reg;
  assign mix1 = crc_bytes(
      {{(8 * HASH_BYTES - CANON_W) {1'b0}}, hop_canon}, POLY_CRC32C
  ) + salt1_used_reg;
  assign scan_bucket = `ARD_OPB_SCAN(hop_data);
  assign expect_index =
      `ARD_OPB_KIND(hop_data)
      == `ARD_OP_SCAN ?
          {4{scan_bucket}} : {mix1[16+:BKT_W], mix1[0+:BKT_W], mix0[16+:BKT_W], mix0[0+:BKT_W]};

  // Cycles since reset, saturating once the delay line is full
  int unsigned since_reset;
  `ARD_COUNT_SINCE_RESET(since_reset, aclk, aresetn, LAT)

  // Entry k holds the operation of k cycles ago
  logic                  valid_history[1:LAT];
  logic [`ARD_OPB_W-1:0] data_history [1:LAT];

  // Clear the valid bits in reset, so that a result left by a short reset is caught
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      for (int stage = 1; stage <= LAT; stage++) valid_history[stage] <= 1'b0;
    end else begin
      valid_history[1] <= op_valid;
      for (int stage = 2; stage <= LAT; stage++) valid_history[stage] <= valid_history[stage-1];
    end
  end

  always_ff @(posedge aclk) begin
    data_history[1] <= op_data;
    for (int stage = 2; stage <= LAT; stage++) data_history[stage] <= data_history[stage-1];
  end

  // Fixed latency, operation unchanged
  a_latency :
  assert property (@(posedge aclk) !aresetn || hop_valid == valid_history[LAT])
  else
    $error(
        "ard_hash: hop_valid %0b, op_valid %0b %0d cycles before",
        hop_valid,
        valid_history[LAT],
        LAT
    );

  // Fields that the kind of operation defines
  logic [ `ARD_OP_W-1:0] hop_kind;
  logic                  key_op;
  logic                  host_op;
  logic [`ARD_OPB_W-1:0] defined_fields;

  assign hop_kind = `ARD_OPB_KIND(hop_data);
  assign key_op = hop_kind == `ARD_OP_PKT || hop_kind == `ARD_OP_INSERT ||
      hop_kind == `ARD_OP_QUERY || hop_kind == `ARD_OP_DELETE;
  assign host_op = hop_kind == `ARD_OP_INSERT || hop_kind == `ARD_OP_QUERY ||
      hop_kind == `ARD_OP_DELETE || hop_kind == `ARD_OP_FLUSH;

  // Skip fields this kind never reads, copied from a command register unset before any command
  always_comb begin
    defined_fields = '1;
    if (!key_op) begin
      `ARD_OPB_KEY(defined_fields) = '0;
    end
    if (!host_op) begin
      `ARD_OPB_HSTATE(defined_fields) = '0;
      `ARD_OPB_HTMO(defined_fields)   = '0;
      `ARD_OPB_HRULE(defined_fields)  = '0;
    end
  end

  a_operation :
  assert property (@(posedge aclk) !aresetn || !hop_valid || since_reset < LAT ||
                   ((hop_data ^ data_history[LAT]) & defined_fields) == '0)
  else $error("ard_hash: operation changed on its way");

  // Lower endpoint first, side set when the source is the higher one
  a_canon :
  assert property (@(posedge aclk) !aresetn || !hop_valid || !key_op || hop_canon == expect_canon)
  else $error("ard_hash: canonical key differs from the ordered endpoints");

  a_dir :
  assert property (@(posedge aclk) !aresetn || !hop_valid || !key_op || hop_dir == expect_dir)
  else $error("ard_hash: side %0b, expected %0b", hop_dir, expect_dir);

  // Bucket indices against the byte-serial reference, or the scanner index
  a_index :
  assert property (@(posedge aclk) !aresetn || !hop_valid || since_reset < 2 ||
                   hop_index == expect_index)
  else $error("ard_hash: bucket indices %h, expected %h", hop_index, expect_index);

  // Coverage
  c_side_swapped :
  cover property (@(posedge aclk) aresetn && hop_valid && hop_dir);

  c_echo :
  cover property (@(posedge aclk) aresetn && hop_valid && echo);

endmodule
