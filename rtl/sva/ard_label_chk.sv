// Label unit checker

`include "ard_defs.vh"

module ard_label_chk #(
    parameter int LEVELS = `ARD_LBL_LEVELS,
    parameter int SERVE_MAX = 4
) (
    input logic aclk,
    input logic aresetn,

    input logic                  op_valid,
    input logic [`ARD_OPB_W-1:0] op_data,

    input logic                            tbl_req,
    input logic                            tbl_we,
    input logic                            tbl_bank,
    input logic [          `ARD_TBL_W-1:0] tbl_id,
    input logic [     `ARD_TBL_ADDR_W-1:0] tbl_addr,
    input logic [`ARD_LBL_LEAF_NODE_W-1:0] tbl_wdata,
    input logic                            tbl_ack,
    input logic [     `ARD_TBL_DATA_W-1:0] tbl_rdata,

    input logic lbl_valid,

    input logic [2*LEVELS-1:0] src_busy,
    input logic [2*LEVELS-1:0] dst_busy
);

  localparam int LATENCY = `ARD_LBL_LAT;
  localparam int LEVEL_STAGES = 3;
  localparam int HISTORY = LATENCY + 1;

  logic op_packet;
  logic owned;
  logic [`ARD_LBL_LEAF_NODE_W+`ARD_TBL_ADDR_W+`ARD_TBL_W+1:0] request;
  logic [`ARD_LBL_LEAF_NODE_W+`ARD_TBL_ADDR_W+`ARD_TBL_W+1:0] last_request;
  logic [1:0] stamp;
  logic [1:0] stamp_history[1:HISTORY];

  assign op_packet = op_valid && `ARD_OPB_KIND(op_data) == `ARD_OP_PKT;
  assign owned = tbl_id <= `ARD_T_LBL_DST4;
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
  else $error("label: tbl_ack without an owned request");

  one_ack_per_request :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) tbl_ack |=> !tbl_ack)
  else $error("label: tbl_ack held for two cycles");

  request_served :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_req && owned |-> ##[0:SERVE_MAX] tbl_ack)
  else $error("label: request not served within %0d cycles", SERVE_MAX);

  rdata_zero_between_acks :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) !tbl_ack |-> tbl_rdata == '0)
  else $error("label: tbl_rdata not zero outside an ack");

  request_held :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_req && owned && !tbl_ack |=> tbl_req && request == last_request)
  else $error("label: request changed before its ack");

  // One result per packet at the fixed latency
  result_latency :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) lbl_valid == |stamp_history[LATENCY])
  else $error("label: lbl_valid does not follow a packet by %0d cycles", LATENCY);

  // Every level reads the bank stamped on its packet, at its own stage
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int READ_STAGE = 1 + LEVEL_STAGES * level;

    src_stamped_bank :
    assert property (@(posedge aclk) disable iff (!$sampled(
        aresetn
    )) src_busy[2*level+:2] == stamp_history[READ_STAGE])
    else $error("label: source level %0d read a bank not stamped on its packet", level + 1);

    dst_stamped_bank :
    assert property (@(posedge aclk) disable iff (!$sampled(
        aresetn
    )) dst_busy[2*level+:2] == stamp_history[READ_STAGE])
    else $error("label: destination level %0d read a bank not stamped on its packet", level + 1);
  end

  // Coverage of the port meeting traffic
  write_beside_traffic :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_ack && tbl_we && |stamp_history[2]);

  read_waits_for_traffic :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_req && owned && !tbl_we ##1 tbl_req && owned && !tbl_we ##1 tbl_req && owned && !tbl_we ##1
      tbl_ack);

endmodule
