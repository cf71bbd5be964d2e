// Parser Ethernet and fixed IP header decode

`include "ard_defs.vh"

module ard_parse_head (
    input  wire                   aclk,
    input  wire [`ARD_DATA_W-1:0] beat_data,
    input  wire [            6:0] beat_bytes,
    input  wire                   beat_last,
    output wire [ `ARD_EXC_W-1:0] head_exc,
    output wire                   head_ipv4,
    output wire                   head_ipv6,
    output wire [            1:0] head_tags,
    output wire [            7:0] head_proto,
    output wire                   head_frag,
    output wire [            5:0] head_l4_index,
    output wire [           15:0] head_l4_length,
    output wire [           15:0] head_ip_length,
    output wire [           16:0] head_ip_end
);

  localparam BYTE_W = 8;
  localparam BEAT_BYTES = `ARD_KEEP_W;
  localparam COUNT_W = 7;
  localparam TAG_W = 2;
  localparam TYPE_W = 16;
  localparam ETH_HEADER = 14;
  localparam TAG_BYTES = 4;
  localparam L3_BYTES = 10;
  localparam L3_W = L3_BYTES * BYTE_W;
  localparam IPV4_MIN_IHL = 5;
  localparam IPV6_HEADER = 40;
  localparam [5:0] L4_INDEX_BIAS = 6'd5;
  localparam INDEX_W = 6;
  localparam LENGTH_W = 16;
  localparam END_W = 17;
  // Stages after the first beat, the last one aligned with the gather point
  localparam DELAY_STAGES = `ARD_PARSE_LAST - 3;

  localparam [TYPE_W-1:0] TYPE_VLAN = 16'h8100;
  localparam [TYPE_W-1:0] TYPE_QINQ = 16'h88A8;
  localparam [TYPE_W-1:0] TYPE_IPV4 = 16'h0800;
  localparam [TYPE_W-1:0] TYPE_IPV6 = 16'h86DD;

  function is_tag;
    input [TYPE_W-1:0] ether_type;
    begin
      is_tag = (ether_type == TYPE_VLAN) || (ether_type == TYPE_QINQ);
    end
  endfunction

  function [TYPE_W-1:0] field16;
    input [`ARD_DATA_W-1:0] data;
    input integer offset;
    begin
      field16 = {data[BYTE_W*offset+:BYTE_W], data[BYTE_W*(offset+1)+:BYTE_W]};
    end
  endfunction

  // Ethernet and VLAN tags
  wire [    TYPE_W-1:0] ether_type0 = field16(beat_data, 12);
  wire [    TYPE_W-1:0] ether_type1 = field16(beat_data, 16);
  wire [    TYPE_W-1:0] ether_type2 = field16(beat_data, 20);
  wire [   COUNT_W-1:0] beat_avail = beat_last ? beat_bytes : BEAT_BYTES[COUNT_W-1:0];

  reg  [`ARD_EXC_W-1:0] l2_exc;
  reg  [     TAG_W-1:0] l2_tags;
  reg  [    TYPE_W-1:0] l2_type;

  always @(*) begin
    l2_exc  = `ARD_EXC_NONE;
    l2_tags = 2'd0;
    l2_type = ether_type0;
    if (beat_avail < 7'd14) begin
      l2_exc = `ARD_EXC_L2_RUNT;
    end else if (is_tag(ether_type0)) begin
      if (beat_avail < 7'd18) begin
        l2_exc = `ARD_EXC_L2_RUNT;
      end else if (is_tag(ether_type1)) begin
        if (beat_avail < 7'd22) begin
          l2_exc = `ARD_EXC_L2_RUNT;
        end else if (is_tag(ether_type2)) begin
          l2_exc = `ARD_EXC_NON_IP;
        end else begin
          l2_tags = 2'd2;
          l2_type = ether_type2;
        end
      end else begin
        l2_tags = 2'd1;
        l2_type = ether_type1;
      end
    end
    if ((l2_exc == `ARD_EXC_NONE) && (l2_type != TYPE_IPV4) && (l2_type != TYPE_IPV6)) begin
      l2_exc = `ARD_EXC_NON_IP;
    end
  end

  // Align the IP header
  // Type of service and TTL are not read
  // verilator lint_off UNUSEDSIGNAL
  reg [L3_W-1:0] l3_bytes;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    case (l2_tags)
      2'd1: l3_bytes = beat_data[BYTE_W*(ETH_HEADER+TAG_BYTES)+:L3_W];
      2'd2: l3_bytes = beat_data[BYTE_W*(ETH_HEADER+2*TAG_BYTES)+:L3_W];
      default: l3_bytes = beat_data[BYTE_W*ETH_HEADER+:L3_W];
    endcase
  end

  // A1: Ethernet result and the IP fields
  reg [`ARD_EXC_W-1:0] a1_exc_reg;
  reg                  a1_ipv4_reg;
  reg                  a1_ipv6_reg;
  reg [     TAG_W-1:0] a1_tags_reg;
  reg [   COUNT_W-1:0] a1_avail_reg;
  reg [           3:0] a1_version_reg;
  reg [           3:0] a1_ihl_reg;
  reg [  LENGTH_W-1:0] a1_total_reg;
  reg                  a1_offset_reg;
  reg [    BYTE_W-1:0] a1_ipv4_proto_reg;
  reg [  LENGTH_W-1:0] a1_payload_reg;
  reg [    BYTE_W-1:0] a1_next_reg;

  always @(posedge aclk) begin
    a1_exc_reg        <= l2_exc;
    a1_ipv4_reg       <= (l2_exc == `ARD_EXC_NONE) && (l2_type == TYPE_IPV4);
    a1_ipv6_reg       <= (l2_exc == `ARD_EXC_NONE) && (l2_type == TYPE_IPV6);
    a1_tags_reg       <= l2_tags;
    a1_avail_reg      <= beat_avail;
    a1_version_reg    <= l3_bytes[4+:4];
    a1_ihl_reg        <= l3_bytes[0+:4];
    a1_total_reg      <= {l3_bytes[BYTE_W*2+:BYTE_W], l3_bytes[BYTE_W*3+:BYTE_W]};
    a1_offset_reg     <= |{l3_bytes[BYTE_W*6+:5], l3_bytes[BYTE_W*7+:BYTE_W]};
    a1_ipv4_proto_reg <= l3_bytes[BYTE_W*9+:BYTE_W];
    a1_payload_reg    <= {l3_bytes[BYTE_W*4+:BYTE_W], l3_bytes[BYTE_W*5+:BYTE_W]};
    a1_next_reg       <= l3_bytes[BYTE_W*6+:BYTE_W];
  end

  // IP header checks within the first beat
  wire [   COUNT_W-1:0] l3_offset = ETH_HEADER + TAG_BYTES * a1_tags_reg;
  wire [           5:0] ipv4_header = {a1_ihl_reg, 2'b00};

  reg  [`ARD_EXC_W-1:0] l3_exc;

  always @(*) begin
    l3_exc = a1_exc_reg;
    if (a1_exc_reg != `ARD_EXC_NONE) begin
      l3_exc = a1_exc_reg;
    end else if (a1_ipv4_reg) begin
      if (a1_avail_reg < l3_offset + 7'd1) begin
        l3_exc = `ARD_EXC_L3_TRUNC;
      end else if ((a1_version_reg != 4'd4) || (a1_ihl_reg < IPV4_MIN_IHL)) begin
        l3_exc = `ARD_EXC_IPV4_HDR;
      end else if (a1_avail_reg < l3_offset + 7'd4) begin
        l3_exc = `ARD_EXC_L3_TRUNC;
      end else if (a1_total_reg < {10'd0, ipv4_header}) begin
        l3_exc = `ARD_EXC_IPV4_HDR;
      end
    end else begin
      // IPv6, the only other type that has no exception by now
      if (a1_avail_reg < l3_offset + 7'd1) begin
        l3_exc = `ARD_EXC_L3_TRUNC;
      end else if (a1_version_reg != 4'd6) begin
        l3_exc = `ARD_EXC_IPV6_HDR;
      end else if (a1_avail_reg < l3_offset + IPV6_HEADER) begin
        l3_exc = `ARD_EXC_L3_TRUNC;
      end else if (a1_payload_reg == 16'd0) begin
        l3_exc = `ARD_EXC_IPV6_HDR;
      end
    end
  end

  // Index of the L4 header in 4-byte units from byte 34, IPv4 only
  wire [   INDEX_W-1:0] ipv4_l4_index = {4'd0, a1_tags_reg} + {2'd0, a1_ihl_reg} - L4_INDEX_BIAS;
  wire [     END_W-1:0] ipv4_end = {1'b0, a1_total_reg} + {10'd0, l3_offset};
  wire [     END_W-1:0] ipv6_end = {1'b0, a1_payload_reg} + {10'd0, l3_offset} + IPV6_HEADER;

  // A2: IP result
  reg  [`ARD_EXC_W-1:0] a2_exc_reg;
  reg                   a2_ipv4_reg;
  reg                   a2_ipv6_reg;
  reg  [     TAG_W-1:0] a2_tags_reg;
  reg  [    BYTE_W-1:0] a2_proto_reg;
  reg                   a2_frag_reg;
  reg  [   INDEX_W-1:0] a2_l4_index_reg;
  reg  [  LENGTH_W-1:0] a2_ipv4_total_reg;
  reg  [           5:0] a2_ipv4_header_reg;
  reg  [  LENGTH_W-1:0] a2_ip_length_reg;
  reg  [     END_W-1:0] a2_ip_end_reg;

  always @(posedge aclk) begin
    a2_exc_reg         <= l3_exc;
    a2_ipv4_reg        <= a1_ipv4_reg;
    a2_ipv6_reg        <= a1_ipv6_reg;
    a2_tags_reg        <= a1_tags_reg;
    a2_proto_reg       <= a1_ipv4_reg ? a1_ipv4_proto_reg : a1_next_reg;
    a2_frag_reg        <= a1_ipv4_reg && a1_offset_reg;
    a2_l4_index_reg    <= ipv4_l4_index;
    a2_ipv4_total_reg  <= a1_total_reg;
    a2_ipv4_header_reg <= ipv4_header;
    a2_ip_length_reg   <= a1_payload_reg;
    a2_ip_end_reg      <= a1_ipv4_reg ? ipv4_end : ipv6_end;
  end

  // IPv4 L4 length
  localparam HEAD_W = `ARD_EXC_W + 2 + TAG_W + BYTE_W + 1 + INDEX_W + 2 * LENGTH_W + END_W;

  wire [HEAD_W-1:0] a3_next = {
    a2_exc_reg,
    a2_ipv4_reg,
    a2_ipv6_reg,
    a2_tags_reg,
    a2_proto_reg,
    a2_frag_reg,
    a2_l4_index_reg,
    a2_ipv4_total_reg - {10'd0, a2_ipv4_header_reg},
    a2_ip_length_reg,
    a2_ip_end_reg
  };

  // Delay to the gather stage
  reg [HEAD_W-1:0] delay_reg[0:DELAY_STAGES];

  always @(posedge aclk) begin : b_delay
    integer stage;
    delay_reg[0] <= a3_next;
    for (stage = 1; stage <= DELAY_STAGES; stage = stage + 1) begin
      delay_reg[stage] <= delay_reg[stage-1];
    end
  end

  assign {
    head_exc,
    head_ipv4,
    head_ipv6,
    head_tags,
    head_proto,
    head_frag,
    head_l4_index,
    head_l4_length,
    head_ip_length,
    head_ip_end
  } = delay_reg[DELAY_STAGES];

endmodule
