// Parser IP length checks and IPv6 extension header walk

`include "ard_defs.vh"

module ard_parse_ext (
    input  wire                           aclk,
    // Only the extension header slots are read
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`ARD_PARSE_WINDOW*8-1:0] window,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [                    8:0] avail,
    input  wire                           ended,
    input  wire [                    8:0] frame_length,
    input  wire [         `ARD_EXC_W-1:0] exc_in,
    input  wire                           ipv4,
    input  wire                           ipv6,
    input  wire [                    1:0] tags,
    input  wire [                    7:0] proto_in,
    input  wire                           frag_in,
    input  wire [                    5:0] l4_index_in,
    input  wire [                   16:0] ip_end,
    output reg  [         `ARD_EXC_W-1:0] exc_out,
    output reg  [                    7:0] proto_out,
    output reg                            frag_out,
    output reg  [                    5:0] l4_index_out
);

  localparam BYTE_W = 8;
  localparam POS_W = 9;
  localparam INDEX_W = 6;
  localparam FAULT_W = 2;
  localparam TAG_W = 2;
  // Extension headers start 4-byte aligned, two bytes past a word, from byte 54
  localparam FIRST = 54;
  localparam SLOT_BYTES = 4;
  localparam SLOTS = (`ARD_IPV6_EXT_LIMIT - FIRST + SLOT_BYTES - 1) / SLOT_BYTES;
  localparam LIMIT = `ARD_IPV6_EXT_LIMIT;
  localparam UNIT = 8;
  localparam L4_BASE = 34;
  localparam BASE_SLOTS = (FIRST - L4_BASE) / SLOT_BYTES;

  localparam [FAULT_W-1:0] FAULT_NONE = 2'd0;
  localparam [FAULT_W-1:0] FAULT_LIMIT = 2'd1;
  localparam [FAULT_W-1:0] FAULT_SHORT = 2'd2;

  localparam [BYTE_W-1:0] NH_HOP = 8'd0;
  localparam [BYTE_W-1:0] NH_ROUTING = 8'd43;
  localparam [BYTE_W-1:0] NH_FRAGMENT = 8'd44;
  localparam [BYTE_W-1:0] NH_OPTIONS = 8'd60;

  function is_long;
    input [BYTE_W-1:0] next_header;
    begin
      is_long = (next_header == NH_HOP) || (next_header == NH_ROUTING) ||
          (next_header == NH_OPTIONS);
    end
  endfunction

  // Check the IP lengths against the frame
  wire [`ARD_EXC_W-1:0] short_exc = ended ? `ARD_EXC_L3_TRUNC : `ARD_EXC_LATE;
  wire [     POS_W-1:0] ipv4_header_end = L4_BASE + SLOT_BYTES * l4_index_in;

  reg  [`ARD_EXC_W-1:0] l3_exc;

  always @(*) begin
    l3_exc = exc_in;
    if (exc_in == `ARD_EXC_NONE) begin
      if (ipv4 && (ipv4_header_end > avail)) begin
        l3_exc = short_exc;
      end else if (ended && (ip_end > {8'd0, frame_length})) begin
        l3_exc = `ARD_EXC_L3_TRUNC;
      end
    end
  end

  // Decode every slot where an extension header can start
  wire [        SLOTS-1:0] slot_long;
  wire [        SLOTS-1:0] slot_frag;
  wire [        SLOTS-1:0] slot_offset;
  wire [ BYTE_W*SLOTS-1:0] slot_next;
  wire [INDEX_W*SLOTS-1:0] slot_index;
  wire [  SLOTS*SLOTS-1:0] slot_succ;
  wire [FAULT_W*SLOTS-1:0] slot_long_fault;
  wire [FAULT_W*SLOTS-1:0] slot_frag_fault;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam POS = FIRST + SLOT_BYTES * slot;
      // Longest header, in 8-byte units, that still ends inside the limit
      localparam UNITS_LEFT = (LIMIT - POS) / UNIT;
      localparam TOO_FAR = (POS + UNIT > LIMIT);

      wire [ BYTE_W-1:0] next_header = window[BYTE_W*POS+:BYTE_W];
      // Near the limit only a zero length fits
      // verilator lint_off UNUSEDSIGNAL
      wire [ BYTE_W-1:0] ext_length = window[BYTE_W*(POS+1)+:BYTE_W];
      // verilator lint_on UNUSEDSIGNAL
      wire [INDEX_W-1:0] next_index = slot + 2 * ext_length[4:0] + 2;
      wire [  POS_W-1:0] next_pos = FIRST + SLOT_BYTES * next_index;
      wire               past_limit;
      if (UNITS_LEFT == 0) begin : g_full
        assign past_limit = 1'b1;
      end else begin : g_room
        assign past_limit = (ext_length >= UNITS_LEFT);
      end

      wire length_in = (avail >= POS + 2);
      wire body_in = (next_pos <= avail);
      wire offset_in = (avail >= POS + 4);
      wire frag_in_frame = (avail >= POS + UNIT);

      // Faults in the order the header is read. A start too close to the limit fails as past_limit.
      wire [FAULT_W-1:0] long_fault = !length_in ? FAULT_SHORT :
          past_limit ? FAULT_LIMIT :
          !body_in ? FAULT_SHORT : FAULT_NONE;
      wire [FAULT_W-1:0] frag_fault = !offset_in ? FAULT_SHORT :
          TOO_FAR ? FAULT_LIMIT :
          !frag_in_frame ? FAULT_SHORT : FAULT_NONE;

      assign slot_long[slot] = is_long(next_header);
      assign slot_frag[slot] = (next_header == NH_FRAGMENT);
      assign slot_offset[slot] = |{window[BYTE_W*(POS+2)+:BYTE_W], window[BYTE_W*(POS+3)+3+:5]};
      assign slot_next[BYTE_W*slot+:BYTE_W] = next_header;
      // Store the next pointer as an L4 index to spare the walk an offset adder
      assign slot_index[INDEX_W*slot+:INDEX_W] = next_index + BASE_SLOTS;
      assign slot_long_fault[FAULT_W*slot+:FAULT_W] = long_fault;
      assign slot_frag_fault[FAULT_W*slot+:FAULT_W] = frag_fault;

      // Decode the next pointer here so that the walk only selects it
      genvar target;
      for (target = 0; target < SLOTS; target = target + 1) begin : g_succ
        localparam [INDEX_W-1:0] TARGET = target;
        assign slot_succ[SLOTS*slot+target] = (next_index == TARGET);
      end
    end
  endgenerate

  // P2: slot table and walk start
  reg [        SLOTS-1:0] p2_slot_long_reg;
  reg [        SLOTS-1:0] p2_slot_frag_reg;
  reg [        SLOTS-1:0] p2_slot_offset_reg;
  reg [ BYTE_W*SLOTS-1:0] p2_slot_next_reg;
  reg [INDEX_W*SLOTS-1:0] p2_slot_index_reg;
  reg [  SLOTS*SLOTS-1:0] p2_slot_succ_reg;
  reg [FAULT_W*SLOTS-1:0] p2_slot_long_fault_reg;
  reg [FAULT_W*SLOTS-1:0] p2_slot_frag_fault_reg;
  reg [   `ARD_EXC_W-1:0] p2_exc_reg;
  reg                     p2_ipv6_reg;
  reg                     p2_ended_reg;
  reg                     p2_ipv4_frag_reg;
  reg [       BYTE_W-1:0] p2_proto_reg;
  reg [      INDEX_W-1:0] p2_l4_index_reg;
  reg                     p2_done_reg;
  reg [        SLOTS-1:0] p2_onehot_reg;
  reg [      INDEX_W-1:0] p2_index_start_reg;
  reg                     p2_frag_header_reg;

  always @(posedge aclk) begin
    p2_slot_long_reg <= slot_long;
    p2_slot_frag_reg <= slot_frag;
    p2_slot_offset_reg <= slot_offset;
    p2_slot_next_reg <= slot_next;
    p2_slot_index_reg <= slot_index;
    p2_slot_succ_reg <= slot_succ;
    p2_slot_long_fault_reg <= slot_long_fault;
    p2_slot_frag_fault_reg <= slot_frag_fault;
    p2_exc_reg <= l3_exc;
    p2_ipv6_reg <= ipv6;
    p2_ended_reg <= ended;
    p2_ipv4_frag_reg <= frag_in;
    p2_proto_reg <= proto_in;
    p2_l4_index_reg <= l4_index_in;
    p2_done_reg <= !(ipv6 && (l3_exc == `ARD_EXC_NONE) && (is_long(
        proto_in
    ) || (proto_in == NH_FRAGMENT)));
    p2_onehot_reg <= {{(SLOTS - 1) {1'b0}}, 1'b1} << tags;
    p2_index_start_reg <= {{(INDEX_W - TAG_W) {1'b0}}, tags} + BASE_SLOTS;
    p2_frag_header_reg <= (proto_in == NH_FRAGMENT);
  end

  // Walk headers one and two
  wire               step1_done;
  wire [  SLOTS-1:0] step1_onehot;
  wire [INDEX_W-1:0] step1_index;
  wire               step1_frag_header;
  wire [ BYTE_W-1:0] step1_proto;
  wire               step1_frag;
  wire [FAULT_W-1:0] step1_fault;
  wire               step2_done;
  wire [  SLOTS-1:0] step2_onehot;
  wire [INDEX_W-1:0] step2_index;
  wire               step2_frag_header;
  wire [ BYTE_W-1:0] step2_proto;
  wire               step2_frag;
  wire [FAULT_W-1:0] step2_fault;

  ard_parse_ext_step #(
      .SLOTS     (SLOTS),
      .INDEX_BASE(BASE_SLOTS)
  ) u_step1 (
      .slot_long      (p2_slot_long_reg),
      .slot_frag      (p2_slot_frag_reg),
      .slot_offset    (p2_slot_offset_reg),
      .slot_next      (p2_slot_next_reg),
      .slot_index     (p2_slot_index_reg),
      .slot_succ      (p2_slot_succ_reg),
      .slot_long_fault(p2_slot_long_fault_reg),
      .slot_frag_fault(p2_slot_frag_fault_reg),
      .in_done        (p2_done_reg),
      .in_onehot      (p2_onehot_reg),
      .in_index       (p2_index_start_reg),
      .in_frag_header (p2_frag_header_reg),
      .in_proto       (p2_proto_reg),
      .in_frag        (1'b0),
      .in_fault       (FAULT_NONE),
      .out_done       (step1_done),
      .out_onehot     (step1_onehot),
      .out_index      (step1_index),
      .out_frag_header(step1_frag_header),
      .out_proto      (step1_proto),
      .out_frag       (step1_frag),
      .out_fault      (step1_fault)
  );

  ard_parse_ext_step #(
      .SLOTS     (SLOTS),
      .INDEX_BASE(BASE_SLOTS)
  ) u_step2 (
      .slot_long      (p2_slot_long_reg),
      .slot_frag      (p2_slot_frag_reg),
      .slot_offset    (p2_slot_offset_reg),
      .slot_next      (p2_slot_next_reg),
      .slot_index     (p2_slot_index_reg),
      .slot_succ      (p2_slot_succ_reg),
      .slot_long_fault(p2_slot_long_fault_reg),
      .slot_frag_fault(p2_slot_frag_fault_reg),
      .in_done        (step1_done),
      .in_onehot      (step1_onehot),
      .in_index       (step1_index),
      .in_frag_header (step1_frag_header),
      .in_proto       (step1_proto),
      .in_frag        (step1_frag),
      .in_fault       (step1_fault),
      .out_done       (step2_done),
      .out_onehot     (step2_onehot),
      .out_index      (step2_index),
      .out_frag_header(step2_frag_header),
      .out_proto      (step2_proto),
      .out_frag       (step2_frag),
      .out_fault      (step2_fault)
  );

  // P3: walk state after two headers
  reg [        SLOTS-1:0] p3_slot_long_reg;
  reg [        SLOTS-1:0] p3_slot_frag_reg;
  reg [        SLOTS-1:0] p3_slot_offset_reg;
  reg [ BYTE_W*SLOTS-1:0] p3_slot_next_reg;
  reg [INDEX_W*SLOTS-1:0] p3_slot_index_reg;
  reg [  SLOTS*SLOTS-1:0] p3_slot_succ_reg;
  reg [FAULT_W*SLOTS-1:0] p3_slot_long_fault_reg;
  reg [FAULT_W*SLOTS-1:0] p3_slot_frag_fault_reg;
  reg [   `ARD_EXC_W-1:0] p3_exc_reg;
  reg                     p3_ipv6_reg;
  reg                     p3_ended_reg;
  reg                     p3_ipv4_frag_reg;
  reg [       BYTE_W-1:0] p3_proto_reg;
  reg [      INDEX_W-1:0] p3_l4_index_reg;
  reg                     p3_done_reg;
  reg [        SLOTS-1:0] p3_onehot_reg;
  reg [      INDEX_W-1:0] p3_index_walk_reg;
  reg                     p3_frag_header_reg;
  reg [       BYTE_W-1:0] p3_proto_walk_reg;
  reg                     p3_frag_walk_reg;
  reg [      FAULT_W-1:0] p3_fault_reg;

  always @(posedge aclk) begin
    p3_slot_long_reg       <= p2_slot_long_reg;
    p3_slot_frag_reg       <= p2_slot_frag_reg;
    p3_slot_offset_reg     <= p2_slot_offset_reg;
    p3_slot_next_reg       <= p2_slot_next_reg;
    p3_slot_index_reg      <= p2_slot_index_reg;
    p3_slot_succ_reg       <= p2_slot_succ_reg;
    p3_slot_long_fault_reg <= p2_slot_long_fault_reg;
    p3_slot_frag_fault_reg <= p2_slot_frag_fault_reg;
    p3_exc_reg             <= p2_exc_reg;
    p3_ipv6_reg            <= p2_ipv6_reg;
    p3_ended_reg           <= p2_ended_reg;
    p3_ipv4_frag_reg       <= p2_ipv4_frag_reg;
    p3_proto_reg           <= p2_proto_reg;
    p3_l4_index_reg        <= p2_l4_index_reg;
    p3_done_reg            <= step2_done;
    p3_onehot_reg          <= step2_onehot;
    p3_index_walk_reg      <= step2_index;
    p3_frag_header_reg     <= step2_frag_header;
    p3_proto_walk_reg      <= step2_proto;
    p3_frag_walk_reg       <= step2_frag;
    p3_fault_reg           <= step2_fault;
  end

  // Walk headers three and four
  wire               step3_done;
  wire [  SLOTS-1:0] step3_onehot;
  wire [INDEX_W-1:0] step3_index;
  wire               step3_frag_header;
  wire [ BYTE_W-1:0] step3_proto;
  wire               step3_frag;
  wire [FAULT_W-1:0] step3_fault;
  wire               step4_done;
  wire [INDEX_W-1:0] step4_index;
  // The walk ends after the fourth header, so its pointer and class go unread
  // verilator lint_off UNUSEDSIGNAL
  wire [  SLOTS-1:0] step4_onehot;
  wire               step4_frag_header;
  // verilator lint_on UNUSEDSIGNAL
  wire [ BYTE_W-1:0] step4_proto;
  wire               step4_frag;
  wire [FAULT_W-1:0] step4_fault;

  ard_parse_ext_step #(
      .SLOTS     (SLOTS),
      .INDEX_BASE(BASE_SLOTS)
  ) u_step3 (
      .slot_long      (p3_slot_long_reg),
      .slot_frag      (p3_slot_frag_reg),
      .slot_offset    (p3_slot_offset_reg),
      .slot_next      (p3_slot_next_reg),
      .slot_index     (p3_slot_index_reg),
      .slot_succ      (p3_slot_succ_reg),
      .slot_long_fault(p3_slot_long_fault_reg),
      .slot_frag_fault(p3_slot_frag_fault_reg),
      .in_done        (p3_done_reg),
      .in_onehot      (p3_onehot_reg),
      .in_index       (p3_index_walk_reg),
      .in_frag_header (p3_frag_header_reg),
      .in_proto       (p3_proto_walk_reg),
      .in_frag        (p3_frag_walk_reg),
      .in_fault       (p3_fault_reg),
      .out_done       (step3_done),
      .out_onehot     (step3_onehot),
      .out_index      (step3_index),
      .out_frag_header(step3_frag_header),
      .out_proto      (step3_proto),
      .out_frag       (step3_frag),
      .out_fault      (step3_fault)
  );

  ard_parse_ext_step #(
      .SLOTS     (SLOTS),
      .INDEX_BASE(BASE_SLOTS)
  ) u_step4 (
      .slot_long      (p3_slot_long_reg),
      .slot_frag      (p3_slot_frag_reg),
      .slot_offset    (p3_slot_offset_reg),
      .slot_next      (p3_slot_next_reg),
      .slot_index     (p3_slot_index_reg),
      .slot_succ      (p3_slot_succ_reg),
      .slot_long_fault(p3_slot_long_fault_reg),
      .slot_frag_fault(p3_slot_frag_fault_reg),
      .in_done        (step3_done),
      .in_onehot      (step3_onehot),
      .in_index       (step3_index),
      .in_frag_header (step3_frag_header),
      .in_proto       (step3_proto),
      .in_frag        (step3_frag),
      .in_fault       (step3_fault),
      .out_done       (step4_done),
      .out_onehot     (step4_onehot),
      .out_index      (step4_index),
      .out_frag_header(step4_frag_header),
      .out_proto      (step4_proto),
      .out_frag       (step4_frag),
      .out_fault      (step4_fault)
  );

  // A fifth extension header is refused without reading it
  wire [FAULT_W-1:0] walk_fault = step4_done ? step4_fault : FAULT_LIMIT;

  reg [`ARD_EXC_W-1:0] walk_exc;

  always @(*) begin
    case (walk_fault)
      FAULT_LIMIT: walk_exc = `ARD_EXC_IPV6_EXT;
      FAULT_SHORT: walk_exc = p3_ended_reg ? `ARD_EXC_L3_TRUNC : `ARD_EXC_LATE;
      default: walk_exc = `ARD_EXC_NONE;
    endcase
  end

  // P4: L3 result
  always @(posedge aclk) begin
    if (p3_exc_reg != `ARD_EXC_NONE) begin
      exc_out <= p3_exc_reg;
    end else if (p3_ipv6_reg) begin
      exc_out <= walk_exc;
    end else begin
      exc_out <= `ARD_EXC_NONE;
    end
    proto_out    <= p3_ipv6_reg ? step4_proto : p3_proto_reg;
    frag_out     <= p3_ipv6_reg ? step4_frag : p3_ipv4_frag_reg;
    l4_index_out <= p3_ipv6_reg ? step4_index : p3_l4_index_reg;
  end

endmodule
