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
  assert property (@(posedge aclk) disable iff (!aresetn)
      accept |-> (s_axis_tkeep != '0) && ((s_axis_tkeep & (s_axis_tkeep + 1'b1)) == '0))
  else $error("ard_parse %0d: tkeep not contiguous", PORT);

  a_keep_full :
  assert property (@(posedge aclk) disable iff (!aresetn) accept && !s_axis_tlast |-> &s_axis_tkeep)
  else $error("ard_parse %0d: short beat before tlast", PORT);

  a_valid_held :
  assert property (@(posedge aclk) disable iff (!aresetn)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("ard_parse %0d: tvalid dropped before the transfer", PORT);

  // Exactly one key per packet, D cycles after its first beat
  a_key_timing :
  assert property (@(posedge aclk) disable iff (!aresetn) key_valid == first_history[D])
  else
    $error(
        "ard_parse %0d: key_valid %0b, first beat %0d cycles earlier %0b",
        PORT,
        key_valid,
        D,
        first_history[D]
    );

  a_key_after :
  assert property (@(posedge aclk) disable iff (!aresetn) first_accept |-> ##D key_valid)
  else $error("ard_parse %0d: no key %0d cycles after a first beat", PORT, D);

  // Keys in packet order, PSEQ counting from 0 after reset
  a_key_order :
  assert property (@(posedge aclk) disable iff (!aresetn) key_valid |->
  `ARD_KEY_PSEQ(key_data)
  == key_count)
  else $error("ard_parse %0d: PSEQ %0d, expected %0d", PORT, `ARD_KEY_PSEQ(key_data), key_count);

  // Only the newest packet in the pipeline can still be receiving beats
  a_one_open :
  assert property (@(posedge aclk) disable iff (!aresetn) $onehot0(
      track_open
  ) && ((track_open & ~track_valid) == '0))
  else $error("ard_parse %0d: open packets %b in stages %b", PORT, track_open, track_valid);

  // Field rules of every key
  a_exc_known :
  assert property (@(posedge aclk) disable iff (!aresetn) key_valid |->
  `ARD_KEY_EXC(key_data)
  <= `ARD_EXC_LATE)
  else $error("ard_parse %0d: unknown exception %0d", PORT, `ARD_KEY_EXC(key_data));

  a_exc_zero :
  assert property (@(posedge aclk) disable iff (!aresetn) key_valid && (
  `ARD_KEY_EXC(key_data)
  != `ARD_EXC_NONE) |-> (key_data & ~KEEP_MASK) == '0)
  else $error("ard_parse %0d: exception key with fields set", PORT);

  a_ipv4_aligned :
  assert property (@(posedge aclk) disable iff (!aresetn) key_valid && (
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
  assert property (@(posedge aclk) disable iff (!aresetn) key_valid |-> (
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
  assert property (@(posedge aclk) disable iff (!aresetn) key_valid &&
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

  // Cover points
  c_keys_back_to_back :
  cover property (@(posedge aclk) disable iff (!aresetn) key_valid ##1 key_valid);
  c_mac_error :
  cover property (@(posedge aclk) disable iff (!aresetn) key_valid && (
  `ARD_KEY_EXC(key_data)
  == `ARD_EXC_MAC_ERROR));
  c_late :
  cover property (@(posedge aclk) disable iff (!aresetn) key_valid && (
  `ARD_KEY_EXC(key_data)
  == `ARD_EXC_LATE));
  c_tcp_hdr :
  cover property (@(posedge aclk) disable iff (!aresetn) key_valid && (
  `ARD_KEY_EXC(key_data)
  == `ARD_EXC_TCP_HDR));
  c_ipv6_ext :
  cover property (@(posedge aclk) disable iff (!aresetn) key_valid && (
  `ARD_KEY_EXC(key_data)
  == `ARD_EXC_IPV6_EXT));
  c_window_scale :
  cover property (@(posedge aclk) disable iff (!aresetn) key_valid && `ARD_KEY_WSOK(key_data));
  c_fragment :
  cover property (@(posedge aclk) disable iff (!aresetn) key_valid && `ARD_KEY_FRAG(key_data));

endmodule
