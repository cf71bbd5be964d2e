// Parser checker

`include "ard_defs.vh"

module ard_parse_chk #(
    parameter int PORT = 0
) (
    input logic                   aclk,
    input logic                   aresetn,
    input logic [`ARD_KEEP_W-1:0] s_axis_tkeep,
    input logic                   s_axis_tlast,
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic                   key_valid,
    input logic [ `ARD_KEY_W-1:0] key_data,
    input logic [     `ARD_D-2:0] track_valid,
    input logic [     `ARD_D-2:0] track_open
);

  localparam int D = `ARD_D;
  localparam int SEQ_W = `ARD_SEQ_W;
  localparam int TCP_MIN = 20;
  localparam int ETH_HEADER = 14;
  localparam int TAG_BYTES = 4;
  localparam int IPV4_HEADER_MIN = 20;
  localparam int IPV4_HEADER_MAX = 60;
  localparam int IPV6_HEADER = 40;

  // Fields that an exception key keeps
  localparam logic [`ARD_KEY_W-1:0] PSEQ_FIELD =
      {{(`ARD_KEY_W - SEQ_W) {1'b0}}, {SEQ_W{1'b1}}} << `ARD_KEY_PSEQ_LSB;
  localparam logic [`ARD_KEY_W-1:0] EXC_FIELD =
      {{(`ARD_KEY_W - `ARD_EXC_W) {1'b0}}, {`ARD_EXC_W{1'b1}}} << `ARD_KEY_EXC_LSB;
  localparam logic [`ARD_KEY_W-1:0] KEEP_MASK = PSEQ_FIELD | EXC_FIELD;

  // The pipeline is built for these latencies
  initial begin
    assert (`ARD_D - `ARD_PARSE_LAST == 10)
    else $fatal(1, "ard_parse: built for D - PARSE_LAST = 10");
    assert (`ARD_PARSE_WINDOW == 4 * `ARD_KEEP_W)
    else $fatal(1, "ard_parse: built for a four-beat window");
  end

  // First beats, and the cycles since each
  logic             in_packet;
  logic [      D:1] first_history;
  logic [SEQ_W-1:0] key_count;
  wire              accept = s_axis_tvalid && s_axis_tready;
  wire              first_accept = accept && !in_packet;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      in_packet     <= 1'b0;
      first_history <= '0;
      key_count     <= '0;
    end else begin
      if (accept) in_packet <= !s_axis_tlast;
      first_history <= {first_history[D-1:1], first_accept};
      if (key_valid) key_count <= key_count + 1'b1;
    end
  end

  // No transfer while in reset, and tready high from the first cycle after it
  a_ready_reset :
  assert property (@(posedge aclk) !aresetn |-> !s_axis_tready)
  else $error("ard_parse %0d: tready high during reset", PORT);

  a_ready_run :
  assert property (@(posedge aclk) aresetn && $past(aresetn) |-> s_axis_tready)
  else $error("ard_parse %0d: tready low out of reset", PORT);

  // Source rules: tkeep contiguous from byte 0, full except on the last beat
  a_keep_contiguous :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) accept |-> (s_axis_tkeep != '0) && ((s_axis_tkeep & (s_axis_tkeep + 1'b1)) == '0))
  else $error("ard_parse %0d: tkeep not contiguous", PORT);

  a_keep_full :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) accept && !s_axis_tlast |-> &s_axis_tkeep)
  else $error("ard_parse %0d: short beat before tlast", PORT);

  a_valid_held :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("ard_parse %0d: tvalid dropped before the transfer", PORT);

  // Exactly one key per packet, D cycles after its first beat
  a_key_timing :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) key_valid == first_history[D])
  else
    $error(
        "ard_parse %0d: key_valid %0b, first beat %0d cycles earlier %0b",
        PORT,
        key_valid,
        D,
        first_history[D]
    );

  a_key_after :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) first_accept |-> ##D key_valid)
  else $error("ard_parse %0d: no key %0d cycles after a first beat", PORT, D);

  // Keys in packet order, PSEQ counting from 0 after reset
  a_key_order :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid |->
  `ARD_KEY_PSEQ(key_data)
  == key_count)
  else $error("ard_parse %0d: PSEQ %0d, expected %0d", PORT, `ARD_KEY_PSEQ(key_data), key_count);

  // Only the newest packet in the pipeline can still be receiving beats
  a_one_open :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) $onehot0(
      track_open
  ) && ((track_open & ~track_valid) == '0))
  else $error("ard_parse %0d: open packets %b in stages %b", PORT, track_open, track_valid);

  // Field rules of every key
  a_exc_known :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid |->
  `ARD_KEY_EXC(key_data)
  <= `ARD_EXC_LATE)
  else $error("ard_parse %0d: unknown exception %0d", PORT, `ARD_KEY_EXC(key_data));

  a_exc_zero :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid && (
  `ARD_KEY_EXC(key_data)
  != `ARD_EXC_NONE) |-> (key_data & ~KEEP_MASK) == '0)
  else $error("ard_parse %0d: exception key with fields set", PORT);

  a_ipv4_aligned :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid && (
  `ARD_KEY_EXC(key_data)
  == `ARD_EXC_NONE) && !
  `ARD_KEY_FAM(key_data)
  |-> (
  `ARD_KEY_SRC(key_data)
  << 32) == '0 && (
  `ARD_KEY_DST(key_data)
  << 32) == '0)
  else $error("ard_parse %0d: IPv4 address not left-aligned", PORT);

  a_wscale :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid |-> (
  `ARD_KEY_WSCALE(key_data)
  <= 4'd14) && (
  `ARD_KEY_WSOK(key_data)
  || (
  `ARD_KEY_WSCALE(key_data)
  == 4'd0)))
  else
    $error(
        "ard_parse %0d: window scale %0d with WSOK %0b",
        PORT,
        `ARD_KEY_WSCALE(key_data),
        `ARD_KEY_WSOK(key_data)
    );

  a_frag_no_ports :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid &&
  `ARD_KEY_FRAG(key_data)
  |-> (
  `ARD_KEY_SPORT(key_data)
  == '0) && (
  `ARD_KEY_DPORT(key_data)
  == '0) && (
  `ARD_KEY_FLAGS(key_data)
  == '0) && (
  `ARD_KEY_SEQ(key_data)
  == '0) && (
  `ARD_KEY_ACK(key_data)
  == '0) && (
  `ARD_KEY_WIN(key_data)
  == '0) && !
  `ARD_KEY_WSOK(key_data)
  )
  else $error("ard_parse %0d: fragment key with L4 fields", PORT);

  // TCP fields of the SYN proxy
  wire [`ARD_EXC_W-1:0] key_exc = `ARD_KEY_EXC(key_data);
  wire [7:0] key_proto = `ARD_KEY_PROTO(key_data);
  wire key_frag = `ARD_KEY_FRAG(key_data);
  wire key_ipv6 = `ARD_KEY_FAM(key_data);
  wire [15:0] key_mss = `ARD_KEY_MSS(key_data);
  wire key_mssok = `ARD_KEY_MSSOK(key_data);
  wire [15:0] key_csum = `ARD_KEY_CSUM(key_data);
  wire [7:0] key_l4off = `ARD_KEY_L4OFF(key_data);
  wire [1:0] key_nvlan = `ARD_KEY_NVLAN(key_data);
  wire key_tcp = key_valid && (key_exc == `ARD_EXC_NONE) && (key_proto == `ARD_PROTO_TCP) && !key_frag;
  wire [8:0] key_offset = {1'b0, key_l4off};
  wire [8:0] l3_start = 9'(ETH_HEADER) + 9'(TAG_BYTES) * {7'd0, key_nvlan};
  wire [8:0] ipv6_ext_bytes = key_offset - l3_start - 9'(IPV6_HEADER);

  a_tcp_fields_zero :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid && !key_tcp |-> (key_mss == '0) && !key_mssok && (key_csum == '0) &&
      (key_l4off == '0) && (key_nvlan == '0))
  else
    $error(
        "ard_parse %0d: class %0d protocol %0d FRAG %0b with MSS %0d/%0b CSUM %h L4OFF %0d NVLAN %0d",
        PORT,
        key_exc,
        key_proto,
        key_frag,
        key_mss,
        key_mssok,
        key_csum,
        key_l4off,
        key_nvlan
    );

  a_mss_present :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid && !key_mssok |-> key_mss == '0)
  else $error("ard_parse %0d: MSS %0d without MSSOK", PORT, key_mss);

  a_tcp_in_window :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_tcp |-> (key_nvlan <= 2'd2) && (32'(key_offset) + TCP_MIN <= `ARD_PARSE_WINDOW))
  else $error("ard_parse %0d: TCP header at byte %0d with %0d tags", PORT, key_l4off, key_nvlan);

  // Offsets follow from the tags and the IP header, whose lengths come in 4- and 8-byte units
  a_tcp_offset_ipv4 :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_tcp && !key_ipv6 |-> (key_offset >= l3_start + 9'(IPV4_HEADER_MIN)) &&
      (key_offset <= l3_start + 9'(IPV4_HEADER_MAX)) && (key_offset[1:0] == 2'd2))
  else
    $error("ard_parse %0d: IPv4 TCP header at byte %0d with %0d tags", PORT, key_l4off, key_nvlan);

  a_tcp_offset_ipv6 :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_tcp && key_ipv6 |-> (key_offset >= l3_start + 9'(IPV6_HEADER)) &&
      (ipv6_ext_bytes[2:0] == 3'd0) && (32'(key_offset) < `ARD_IPV6_EXT_LIMIT))
  else
    $error("ard_parse %0d: IPv6 TCP header at byte %0d with %0d tags", PORT, key_l4off, key_nvlan);

  // Cover points
  c_keys_back_to_back :
  cover property (@(posedge aclk) disable iff (!$sampled(aresetn)) key_valid ##1 key_valid);
  c_mac_error :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid && (
  `ARD_KEY_EXC(key_data)
  == `ARD_EXC_MAC_ERROR));
  c_late :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid && (
  `ARD_KEY_EXC(key_data)
  == `ARD_EXC_LATE));
  c_tcp_hdr :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid && (
  `ARD_KEY_EXC(key_data)
  == `ARD_EXC_TCP_HDR));
  c_ipv6_ext :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid && (
  `ARD_KEY_EXC(key_data)
  == `ARD_EXC_IPV6_EXT));
  c_window_scale :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid &&
  `ARD_KEY_WSOK(key_data)
  );
  c_fragment :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_valid &&
  `ARD_KEY_FRAG(key_data)
  );
  c_mss :
  cover property (@(posedge aclk) disable iff (!$sampled(aresetn)) key_tcp && key_mssok);
  c_tcp_two_tags :
  cover property (@(posedge aclk) disable iff (!$sampled(aresetn)) key_tcp && (key_nvlan == 2'd2));
  c_tcp_after_extensions :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_tcp && key_ipv6 && (ipv6_ext_bytes != '0));
  c_tcp_ipv4_options :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) key_tcp && !key_ipv6 && (key_offset > l3_start + 9'(IPV4_HEADER_MIN)));

endmodule
