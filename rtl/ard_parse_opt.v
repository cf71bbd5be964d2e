// Parser TCP option walk

`include "ard_defs.vh"

module ard_parse_opt (
    input  wire         aclk,
    // Only the data offset and the option bytes are read
    // verilator lint_off UNUSEDSIGNAL
    input  wire [511:0] header,
    // verilator lint_on UNUSEDSIGNAL
    output reg          option_error,
    output reg          option_wsok,
    output reg  [  3:0] option_wscale,
    output reg          option_mssok,
    output reg  [ 15:0] option_mss
);

  localparam BYTE_W = 8;
  localparam FIRST = 20;
  localparam OPTION_BYTES = 40;
  localparam POS_W = 6;
  localparam SCALE_W = 4;
  localparam MSS_W = 16;
  localparam [BYTE_W-1:0] SCALE_MAX = {4'd0, `ARD_WSCALE_MAX};
  localparam [BYTE_W-1:0] KIND_END = 8'd0;
  localparam [BYTE_W-1:0] KIND_NOP = 8'd1;
  localparam [BYTE_W-1:0] KIND_MSS = 8'd2;
  localparam [BYTE_W-1:0] KIND_SCALE = 8'd3;
  localparam [BYTE_W-1:0] SCALE_LENGTH = 8'd3;
  localparam [BYTE_W-1:0] MSS_LENGTH = 8'd4;
  localparam [BYTE_W-1:0] MIN_LENGTH = 8'd2;

  // Summary of the walk from one entry byte to where it leaves a segment
  localparam SUM_W = 30;
  localparam TERM = 29;
  localparam ERR = 28;
  localparam WSV = 27;
  localparam MSV = 26;
  localparam MSS_LSB = 10;
  localparam WS_LSB = 6;
  localparam EXIT_LSB = 0;

  function [SUM_W-1:0] chain;
    input [SUM_W-1:0] first;
    input [SUM_W-1:0] second;
    begin
      chain[TERM] = second[TERM];
      chain[ERR] = first[ERR] | second[ERR];
      chain[WSV] = first[WSV] | second[WSV];
      chain[WS_LSB+:SCALE_W] = second[WSV] ? second[WS_LSB+:SCALE_W] : first[WS_LSB+:SCALE_W];
      chain[MSV] = first[MSV] | second[MSV];
      chain[MSS_LSB+:MSS_W] = second[MSV] ? second[MSS_LSB+:MSS_W] : first[MSS_LSB+:MSS_W];
      chain[EXIT_LSB+:POS_W] = second[EXIT_LSB+:POS_W];
    end
  endfunction

  // Look-ahead flags of a summary, each set while the walk has not ended and
  // its exit still lies inside the entry's segment of 4, 8, 16 or 32 bytes
  localparam STAY_W = 4;
  localparam STAY4 = 0;
  localparam STAY8 = 1;
  localparam STAY16 = 2;
  localparam STAY32 = 3;

  // Widths of an entry index inside a pair, quad, octet and block of sixteen
  localparam PAIR_BITS = 1;
  localparam QUAD_BITS = 2;
  localparam OCTET_BITS = 3;
  localparam BLOCK16_BITS = 4;

  // Option area end, from the start of the TCP header
  wire [                    3:0] data_offset = header[BYTE_W*12+4+:4];
  wire                           has_options = (data_offset > 4'd5);
  wire [                    8:0] area_end = {3'd0, data_offset, 2'b00};

  // Summarize every byte as an entry
  wire [ SUM_W*OPTION_BYTES-1:0] single;
  wire [STAY_W*OPTION_BYTES-1:0] single_stays;

  genvar entry;
  generate
    for (entry = 0; entry < OPTION_BYTES; entry = entry + 1) begin : g_single
      localparam [8:0] QUAD_END = entry - entry % 4 + 4;
      localparam [8:0] OCTET_END = entry - entry % 8 + 8;
      localparam [8:0] BLOCK16_END = entry - entry % 16 + 16;
      localparam [8:0] BLOCK32_END = entry - entry % 32 + 32;

      wire [BYTE_W-1:0] kind = header[BYTE_W*(FIRST+entry)+:BYTE_W];
      wire [BYTE_W-1:0] length = header[BYTE_W*(FIRST+entry+1)+:BYTE_W];
      wire [BYTE_W-1:0] value = header[BYTE_W*(FIRST+entry+2)+:BYTE_W];
      wire [MSS_W-1:0] mss = {value, header[BYTE_W*(FIRST+entry+3)+:BYTE_W]};
      wire [8:0] target = entry + length;
      wire bad = (length < MIN_LENGTH) || ((kind == KIND_SCALE) && (length != SCALE_LENGTH));
      wire [POS_W-1:0] nop_exit = entry + 1;

      // Compare the option end with the area end from the start of the TCP
      // header, so that no subtraction of the area end precedes the compares
      wire [8:0] reach = length + (FIRST + entry);
      wire past = !has_options || (reach > area_end);
      wire ends = !has_options || (reach >= area_end);
      wire nop_ends = !has_options || (FIRST + entry + 1 >= area_end);
      wire [8:0] position = (kind == KIND_NOP) ? {3'd0, nop_exit} : target;

      reg [SUM_W-1:0] summary;

      always @(*) begin
        summary = {SUM_W{1'b0}};
        if (kind == KIND_END) begin
          summary[TERM] = 1'b1;
        end else if (kind == KIND_NOP) begin
          summary[TERM] = nop_ends;
          summary[EXIT_LSB+:POS_W] = nop_exit;
        end else begin
          summary[TERM] = bad || ends;
          summary[ERR] = bad || past;
          summary[WSV] = (kind == KIND_SCALE) && !bad && !past;
          summary[WS_LSB+:SCALE_W] = (value > SCALE_MAX) ? SCALE_MAX[SCALE_W-1:0] : value[SCALE_W-1:0];
          // An MSS option of another length is skipped like an unknown kind
          summary[MSV] = (kind == KIND_MSS) && (length == MSS_LENGTH) && !past;
          summary[MSS_LSB+:MSS_W] = mss;
          summary[EXIT_LSB+:POS_W] = target[POS_W-1:0];
        end
      end

      assign single[SUM_W*entry+:SUM_W] = summary;

      // Compare the exit with the segment ends here, off the merge chain
      wire [STAY_W-1:0] stay;
      assign stay[STAY4] = !summary[TERM] && (position < QUAD_END);
      assign stay[STAY8] = !summary[TERM] && (position < OCTET_END);
      assign stay[STAY16] = !summary[TERM] && (position < BLOCK16_END);
      assign stay[STAY32] = !summary[TERM] && (position < BLOCK32_END);
      assign single_stays[STAY_W*entry+:STAY_W] = stay;
    end
  endgenerate

  // Merge pairs
  wire [ SUM_W*OPTION_BYTES-1:0] pairs;
  wire [STAY_W*OPTION_BYTES-1:0] pair_stays;

  generate
    for (entry = 0; entry < OPTION_BYTES; entry = entry + 1) begin : g_pair
      if (entry % 2 == 0) begin : g_left
        wire [SUM_W-1:0] near = single[SUM_W*entry+:SUM_W];
        wire [SUM_W-1:0] far = single[SUM_W*(entry+1)+:SUM_W];
        wire [STAY_W-1:0] near_stay = single_stays[STAY_W*entry+:STAY_W];
        wire [STAY_W-1:0] far_stay = single_stays[STAY_W*(entry+1)+:STAY_W];
        wire enter = !near[TERM] && (near[EXIT_LSB+:POS_W] == entry + 1);
        assign pairs[SUM_W*entry+:SUM_W] = enter ? chain(near, far) : near;
        assign pair_stays[STAY_W*entry+:STAY_W] = enter ? far_stay : near_stay;
      end else begin : g_right
        assign pairs[SUM_W*entry+:SUM_W] = single[SUM_W*entry+:SUM_W];
        assign pair_stays[STAY_W*entry+:STAY_W] = single_stays[STAY_W*entry+:STAY_W];
      end
    end
  endgenerate

  // Merge into segments of four. Each merge enters on a flag of its near
  // summary and passes on the flags of the summary it takes, so that no
  // exit is compared on the way.
  wire [ SUM_W*OPTION_BYTES-1:0] quads;
  wire [STAY_W*OPTION_BYTES-1:0] quad_stays;

  generate
    for (entry = 0; entry < OPTION_BYTES; entry = entry + 1) begin : g_quad
      localparam BASE = entry - entry % 4;
      if (entry - BASE < 2) begin : g_left
        wire [    SUM_W-1:0] near = pairs[SUM_W*entry+:SUM_W];
        wire [PAIR_BITS-1:0] offset = near[EXIT_LSB+:PAIR_BITS];
        wire [  SUM_W*2-1:0] half = pairs[SUM_W*(BASE+2)+:SUM_W*2];
        wire [    SUM_W-1:0] far = half[SUM_W*offset+:SUM_W];
        wire [   STAY_W-1:0] near_stay = pair_stays[STAY_W*entry+:STAY_W];
        wire [ STAY_W*2-1:0] half_stays = pair_stays[STAY_W*(BASE+2)+:STAY_W*2];
        wire [   STAY_W-1:0] far_stay = half_stays[STAY_W*offset+:STAY_W];
        wire                 enter = near_stay[STAY4];
        assign quads[SUM_W*entry+:SUM_W] = enter ? chain(near, far) : near;
        assign quad_stays[STAY_W*entry+:STAY_W] = enter ? far_stay : near_stay;
      end else begin : g_right
        assign quads[SUM_W*entry+:SUM_W] = pairs[SUM_W*entry+:SUM_W];
        assign quad_stays[STAY_W*entry+:STAY_W] = pair_stays[STAY_W*entry+:STAY_W];
      end
    end
  endgenerate

  // O1: quad summaries
  reg [ SUM_W*OPTION_BYTES-1:0] o1_quads_reg;
  reg [STAY_W*OPTION_BYTES-1:0] o1_stays_reg;
  reg                           o1_has_options_reg;

  always @(posedge aclk) begin
    o1_quads_reg       <= quads;
    o1_stays_reg       <= quad_stays;
    o1_has_options_reg <= has_options;
  end

  // Merge into segments of eight
  // The walk enters the first eight bytes at byte 20 only
  // verilator lint_off UNUSEDSIGNAL
  wire [ SUM_W*OPTION_BYTES-1:0] octets;
  wire [STAY_W*OPTION_BYTES-1:0] octet_stays;
  // verilator lint_on UNUSEDSIGNAL

  generate
    for (entry = 0; entry < OPTION_BYTES; entry = entry + 1) begin : g_octet
      localparam BASE = entry - entry % 8;
      if (entry - BASE < 4) begin : g_left
        wire [    SUM_W-1:0] near = o1_quads_reg[SUM_W*entry+:SUM_W];
        wire [QUAD_BITS-1:0] offset = near[EXIT_LSB+:QUAD_BITS];
        wire [  SUM_W*4-1:0] half = o1_quads_reg[SUM_W*(BASE+4)+:SUM_W*4];
        wire [    SUM_W-1:0] far = half[SUM_W*offset+:SUM_W];
        wire [   STAY_W-1:0] near_stay = o1_stays_reg[STAY_W*entry+:STAY_W];
        wire [ STAY_W*4-1:0] half_stays = o1_stays_reg[STAY_W*(BASE+4)+:STAY_W*4];
        wire [   STAY_W-1:0] far_stay = half_stays[STAY_W*offset+:STAY_W];
        wire                 enter = near_stay[STAY8];
        assign octets[SUM_W*entry+:SUM_W] = enter ? chain(near, far) : near;
        assign octet_stays[STAY_W*entry+:STAY_W] = enter ? far_stay : near_stay;
      end else begin : g_right
        assign octets[SUM_W*entry+:SUM_W] = o1_quads_reg[SUM_W*entry+:SUM_W];
        assign octet_stays[STAY_W*entry+:STAY_W] = o1_stays_reg[STAY_W*entry+:STAY_W];
      end
    end
  endgenerate

  // Walk from byte 20 over the first sixteen bytes
  wire [SUM_W-1:0] start8 = octets[0+:SUM_W];
  wire [OCTET_BITS-1:0] start8_exit = start8[EXIT_LSB+:OCTET_BITS];
  wire [SUM_W*8-1:0] block8 = octets[SUM_W*8+:SUM_W*8];
  wire [SUM_W-1:0] start8_far = block8[SUM_W*start8_exit+:SUM_W];
  wire start8_enter = octet_stays[STAY16];
  wire [SUM_W-1:0] start16 = start8_enter ? chain(start8, start8_far) : start8;
  wire [STAY_W*8-1:0] block8_stays = octet_stays[STAY_W*8+:STAY_W*8];
  wire [STAY_W-1:0] start8_far_stay = block8_stays[STAY_W*start8_exit+:STAY_W];
  wire start16_inside = start8_enter ? start8_far_stay[STAY32] : octet_stays[STAY32];

  // Merge bytes 16 to 31 for every entry
  wire [SUM_W*16-1:0] block16;

  generate
    for (entry = 16; entry < 32; entry = entry + 1) begin : g_block16
      if (entry < 24) begin : g_left
        wire [     SUM_W-1:0] near = octets[SUM_W*entry+:SUM_W];
        wire [OCTET_BITS-1:0] offset = near[EXIT_LSB+:OCTET_BITS];
        wire [   SUM_W*8-1:0] half = octets[SUM_W*24+:SUM_W*8];
        wire [     SUM_W-1:0] far = half[SUM_W*offset+:SUM_W];
        wire                  enter = octet_stays[STAY_W*entry+STAY16];
        assign block16[SUM_W*(entry-16)+:SUM_W] = enter ? chain(near, far) : near;
      end else begin : g_right
        assign block16[SUM_W*(entry-16)+:SUM_W] = octets[SUM_W*entry+:SUM_W];
      end
    end
  endgenerate

  // O2: walk after sixteen bytes and the segments still ahead
  reg [   SUM_W-1:0] o2_start_reg;
  reg                o2_start_inside_reg;
  reg [SUM_W*16-1:0] o2_block16_reg;
  reg [ SUM_W*8-1:0] o2_block8_reg;
  reg                o2_has_options_reg;

  always @(posedge aclk) begin
    o2_start_reg        <= start16;
    o2_start_inside_reg <= start16_inside;
    o2_block16_reg      <= block16;
    o2_block8_reg       <= octets[SUM_W*32+:SUM_W*8];
    o2_has_options_reg  <= o1_has_options_reg;
  end

  // Finish the walk over bytes 16 to 39
  wire [BLOCK16_BITS-1:0] start16_exit = o2_start_reg[EXIT_LSB+:BLOCK16_BITS];
  wire [       SUM_W-1:0] start16_far = o2_block16_reg[SUM_W*start16_exit+:SUM_W];
  wire                    start16_enter = o2_start_inside_reg;
  wire [       SUM_W-1:0] start32 = start16_enter ? chain(o2_start_reg, start16_far) : o2_start_reg;
  wire [  OCTET_BITS-1:0] start32_exit = start32[EXIT_LSB+:OCTET_BITS];
  wire [       SUM_W-1:0] start32_far = o2_block8_reg[SUM_W*start32_exit+:SUM_W];
  // A walk that has not ended stays below the option area end, which is at
  // most byte 40, so the last merge needs no bound check
  wire                    start32_enter = !start32[TERM];
  wire [       SUM_W-1:0] walk = start32_enter ? chain(start32, start32_far) : start32;

  // O3: option result
  always @(posedge aclk) begin
    option_error  <= o2_has_options_reg && walk[ERR];
    option_wsok   <= o2_has_options_reg && walk[WSV];
    option_wscale <= (o2_has_options_reg && walk[WSV]) ? walk[WS_LSB+:SCALE_W] : {SCALE_W{1'b0}};
    option_mssok  <= o2_has_options_reg && walk[MSV];
    option_mss    <= (o2_has_options_reg && walk[MSV]) ? walk[MSS_LSB+:MSS_W] : {MSS_W{1'b0}};
  end

endmodule
