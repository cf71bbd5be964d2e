// RFC unit checker

`include "ard_defs.vh"

module ard_rfc_chk #(
    parameter int SERVE_MAX = 4
) (
    input logic aclk,
    input logic aresetn,

    input logic                  op_valid,
    input logic [`ARD_OPB_W-1:0] op_data,
    input logic                  lbl_valid,

    input logic                       tbl_req,
    input logic                       tbl_we,
    input logic                       tbl_bank,
    input logic [     `ARD_TBL_W-1:0] tbl_id,
    input logic [`ARD_TBL_ADDR_W-1:0] tbl_addr,
    input logic [    `ARD_EQID_W-1:0] tbl_wdata,
    input logic                       tbl_ack,
    input logic [`ARD_TBL_DATA_W-1:0] tbl_rdata,

    input logic rfc_valid,
    input logic rfc_match,

    input logic [1:0] sport_busy,
    input logic [1:0] dport_busy,
    input logic [1:0] proto_busy,
    input logic [1:0] t1_busy,
    input logic [1:0] t2_busy,
    input logic [1:0] t3_busy
);

  localparam int LATENCY = `ARD_RFC_LAT;
  localparam int LABEL_LATENCY = `ARD_LBL_LAT;
  localparam int HISTORY = LATENCY + 1;

  // Read stages after the slot cycle
  localparam int PH0_STAGE = 1;
  localparam int T1_STAGE = 7;
  localparam int T2_STAGE = 16;
  localparam int T3_STAGE = 20;

  logic op_packet;
  logic owned;
  logic [`ARD_EQID_W+`ARD_TBL_ADDR_W+`ARD_TBL_W+1:0] request;
  logic [`ARD_EQID_W+`ARD_TBL_ADDR_W+`ARD_TBL_W+1:0] last_request;
  logic [1:0] stamp;
  logic [1:0] stamp_history[1:HISTORY];

  assign op_packet = op_valid && `ARD_OPB_KIND(op_data) == `ARD_OP_PKT;
  assign owned = tbl_id >= `ARD_T_PH0_SPORT && tbl_id <= `ARD_T_BANKREG;
  assign request = {tbl_we, tbl_bank, tbl_id, tbl_addr, tbl_wdata};
  assign stamp = {op_packet && `ARD_OPB_EPOCH(op_data), op_packet && !`ARD_OPB_EPOCH(op_data)};

  // Keep the last request
  always_ff @(posedge aclk) begin
    last_request <= request;
  end

  // Shift each cycle's packet stamp, cleared in reset
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      for (int age = 1; age <= HISTORY; age++) stamp_history[age] <= 2'b00;
    end else begin
      stamp_history[1] <= stamp;
      for (int age = 2; age <= HISTORY; age++) stamp_history[age] <= stamp_history[age-1];
    end
  end

  // Table port handshake
  ack_only_while_req :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) tbl_ack |-> tbl_req && owned)
  else $error("rfc: tbl_ack without an owned request");

  one_ack_per_request :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) tbl_ack |=> !tbl_ack)
  else $error("rfc: tbl_ack held for two cycles");

  request_served :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_req && owned |-> ##[0:SERVE_MAX] tbl_ack)
  else $error("rfc: request not served within %0d cycles", SERVE_MAX);

  rdata_zero_between_acks :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) !tbl_ack |-> tbl_rdata == '0)
  else $error("rfc: tbl_rdata not zero outside an ack");

  request_held :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_req && owned && !tbl_ack |=> tbl_req && request == last_request)
  else $error("rfc: request changed before its ack");

  // Labels arrive for exactly the packets in flight
  label_alignment :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) lbl_valid == |stamp_history[LABEL_LATENCY])
  else $error("rfc: lbl_valid out of step with the packets");

  // One result per packet at the fixed latency
  result_latency :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) rfc_valid == |stamp_history[LATENCY])
  else $error("rfc: rfc_valid does not follow a packet by %0d cycles", LATENCY);

  match_only_when_valid :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) rfc_match |-> rfc_valid)
  else $error("rfc: rfc_match without rfc_valid");

  // Every table reads the bank stamped on its packet, at its own stage
  sport_stamped_bank :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) sport_busy == stamp_history[PH0_STAGE])
  else $error("rfc: source port table read off its stamped bank");

  dport_stamped_bank :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) dport_busy == stamp_history[PH0_STAGE])
  else $error("rfc: destination port table read off its stamped bank");

  proto_stamped_bank :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) proto_busy == stamp_history[PH0_STAGE])
  else $error("rfc: protocol table read off its stamped bank");

  t1_stamped_bank :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) t1_busy == stamp_history[T1_STAGE])
  else $error("rfc: T1 read off its stamped bank");

  t2_stamped_bank :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) t2_busy == stamp_history[T2_STAGE])
  else $error("rfc: T2 read off its stamped bank");

  t3_stamped_bank :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) t3_busy == stamp_history[T3_STAGE])
  else $error("rfc: T3 read off its stamped bank");

  // Coverage of the port meeting traffic
  access_beside_other_bank :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_req && owned &&
      (t1_busy[!tbl_bank] || t2_busy[!tbl_bank] || t3_busy[!tbl_bank]) ##2 tbl_ack);

  request_waits_for_bank :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_req && owned && !tbl_ack ##1 tbl_req && owned && !tbl_ack ##1 tbl_req && owned && !tbl_ack
      ##1 tbl_ack);

endmodule
