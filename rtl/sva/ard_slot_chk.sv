// Slot rotation checker

`include "ard_defs.vh"
`include "sva/ard_since_reset.svh"

module ard_slot_chk (
    input logic                     clk,
    input logic                     aresetn,
    input logic [              1:0] slot,
    input logic                     key0_valid,
    input logic [   `ARD_KEY_W-1:0] key0_data,
    input logic                     key1_valid,
    input logic [   `ARD_KEY_W-1:0] key1_data,
    input logic                     epoch,
    input logic [             31:0] now_us,
    input logic                     fmark,
    input logic [  `ARD_RULE_W-1:0] flush_rule,
    input logic [`ARD_FT_BKT_W-1:0] scan_index,
    input logic                     scan_take,
    input logic                     scan_enable,
    input logic                     hcmd_valid,
    input logic                     hcmd_ready,
    input logic [    `ARD_OP_W-1:0] hcmd_kind,
    input logic [   `ARD_KEY_W-1:0] hcmd_key,
    input logic [    `ARD_ST_W-1:0] hcmd_state,
    input logic [             31:0] hcmd_timeout,
    input logic [  `ARD_RULE_W-1:0] hcmd_rule,
    input logic                     op_valid,
    input logic [   `ARD_OPB_W-1:0] op_data,
    input logic [              1:0] ovr_valid,
    input logic [ 2*`ARD_SEQ_W-1:0] ovr_seq
);

  localparam int KEY_W = `ARD_KEY_W;
  localparam int SEQ_W = `ARD_SEQ_W;
  localparam int QUEUE_DEPTH = `ARD_KEY_FIFO_DEPTH;
  localparam int HOST_SPACING = 16;

  logic [`ARD_OP_W-1:0] op_kind;
  logic                 op_port;
  logic                 op_is_pkt;
  logic                 op_is_host;
  logic                 op_is_flush;

  assign op_kind = `ARD_OPB_KIND(op_data);
  assign op_port = `ARD_OPB_PORT(op_data);
  assign op_is_pkt = op_valid && op_kind == `ARD_OP_PKT;
  assign op_is_flush = op_valid && op_kind == `ARD_OP_FLUSH;
  assign op_is_host  = op_valid && (op_kind == `ARD_OP_INSERT || op_kind == `ARD_OP_QUERY ||
      op_kind == `ARD_OP_DELETE || op_kind == `ARD_OP_FLUSH);

  // Cycles since reset, 0 in the first cycle out of it
  int unsigned since_reset;
  `ARD_COUNT_SINCE_RESET(since_reset, clk, aresetn, 1)

  // Reference key queues, stepped with the specification's rule: at an edge
  // whose slot is the port's the head leaves, then an arriving key is kept
  // if fewer than the queue depth remain.
  logic [KEY_W-1:0] queue0          [$];
  logic [KEY_W-1:0] queue1          [$];
  logic             expect_pkt_reg;
  logic             expect_port_reg;
  logic [KEY_W-1:0] expect_key_reg;
  logic [      1:0] expect_ovr_reg;
  logic [SEQ_W-1:0] expect_seq_reg  [2];

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      queue0.delete();
      queue1.delete();
      expect_pkt_reg <= 1'b0;
      expect_ovr_reg <= 2'b00;
    end else begin
      expect_pkt_reg <= 1'b0;
      expect_ovr_reg <= 2'b00;
      if (slot == `ARD_SLOT_PORT0 && queue0.size() != 0) begin
        expect_pkt_reg  <= 1'b1;
        expect_port_reg <= 1'b0;
        expect_key_reg  <= queue0.pop_front();
      end
      if (slot == `ARD_SLOT_PORT1 && queue1.size() != 0) begin
        expect_pkt_reg  <= 1'b1;
        expect_port_reg <= 1'b1;
        expect_key_reg  <= queue1.pop_front();
      end
      if (key0_valid) begin
        if (queue0.size() < QUEUE_DEPTH) begin
          queue0.push_back(key0_data);
        end else begin
          expect_ovr_reg[0] <= 1'b1;
          expect_seq_reg[0] <= `ARD_KEY_PSEQ(key0_data);
        end
      end
      if (key1_valid) begin
        if (queue1.size() < QUEUE_DEPTH) begin
          queue1.push_back(key1_data);
        end else begin
          expect_ovr_reg[1] <= 1'b1;
          expect_seq_reg[1] <= `ARD_KEY_PSEQ(key1_data);
        end
      end
    end
  end

  // Count maintenance slots since the last host command
  int maint_since_host;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      maint_since_host <= HOST_SPACING;
    end else if (slot == `ARD_SLOT_MAINT) begin
      if (hcmd_valid && hcmd_ready) begin
        maint_since_host <= 1;
      end else if (maint_since_host < HOST_SPACING) begin
        maint_since_host <= maint_since_host + 1;
      end
    end
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !aresetn |=> !op_valid && ovr_valid == 2'b00 && !scan_take)
  else $error("ard_slot: operation or overrun right after a reset cycle");

  a_ready_in_reset :
  assert property (@(posedge clk) !aresetn |-> !hcmd_ready)
  else $error("ard_slot: host command taken in reset");

  // The parser cannot present a key in the first cycle, and the queues do
  // not take one then.
  a_no_key_first_cycle :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset == 0 |-> !key0_valid && !key1_valid)
  else $error("ard_slot: key in the first cycle after reset");

  // Rotation
  a_slot_start :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset == 0 |-> slot == `ARD_SLOT_PORT0)
  else $error("ard_slot: rotation does not start at port 0");

  a_slot_step :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 |-> slot == ($past(
      slot
  ) == `ARD_SLOT_MAINT ? `ARD_SLOT_PORT0 : $past(
      slot
  ) + 2'd1))
  else $error("ard_slot: rotation skipped from %0d to %0d", $past(slot), $sampled(slot));

  // Operation kinds by slot
  a_port_slot_kind :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && op_valid && $past(
      slot
  ) != `ARD_SLOT_MAINT |-> op_is_pkt && op_port == $past(
      slot[0]
  ))
  else $error("ard_slot: port slot carries kind %0d port %0d", op_kind, op_port);

  a_maint_slot_kind :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && op_valid && $past(
      slot
  ) == `ARD_SLOT_MAINT |-> op_is_host || op_kind == `ARD_OP_SCAN)
  else $error("ard_slot: maintenance slot carries kind %0d", op_kind);

  // Host commands
  a_host_kind :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) hcmd_valid |-> hcmd_kind inside {`ARD_OP_INSERT, `ARD_OP_QUERY, `ARD_OP_DELETE, `ARD_OP_FLUSH})
  else $error("ard_slot: host command kind %0d", hcmd_kind);

  a_host_ready_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) hcmd_ready |-> hcmd_valid && slot == `ARD_SLOT_MAINT)
  else $error("ard_slot: host ready outside a taken maintenance slot");

  a_host_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) hcmd_valid && hcmd_ready |-> maint_since_host >= HOST_SPACING)
  else $error("ard_slot: host command %0d maintenance slots after the last", maint_since_host);

  a_host_taken :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) hcmd_valid && slot == `ARD_SLOT_MAINT && maint_since_host >= HOST_SPACING |-> hcmd_ready)
  else $error("ard_slot: open maintenance slot left a host command waiting");

  a_host_op :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) hcmd_valid && hcmd_ready |=> op_valid && op_kind == $past(
      hcmd_kind
  ) &&
  `ARD_OPB_KEY(op_data)
  == $past(
      hcmd_key
  ) &&
  `ARD_OPB_HRULE(op_data)
  == $past(
      hcmd_rule
  ) &&
  `ARD_OPB_HSTATE(op_data)
  == $past(
      hcmd_state
  ) &&
  `ARD_OPB_HTMO(op_data)
  == $past(
      hcmd_timeout
  ))
  else $error("ard_slot: host command not carried by its operation");

  a_host_only_when_taken :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) op_is_host |-> since_reset >= 1 && $past(
      hcmd_valid && hcmd_ready
  ))
  else $error("ard_slot: host operation without a taken command");

  // Scanner steps
  a_scan_take :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) scan_take == (op_valid && op_kind == `ARD_OP_SCAN))
  else $error("ard_slot: scan_take does not match the scan operation");

  a_scan_fill :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && $past(
      slot
  ) == `ARD_SLOT_MAINT && !$past(
      hcmd_ready
  ) && $past(
      scan_enable
  ) |-> scan_take)
  else $error("ard_slot: idle maintenance slot with the scanner enabled");

  a_scan_index :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && scan_take |->
  `ARD_OPB_SCAN(op_data)
  == $past(
      scan_index
  ))
  else $error("ard_slot: scan operation carries the wrong index");

  // Stamps
  a_stamp_epoch_now :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && op_valid |->
  `ARD_OPB_EPOCH(op_data)
  == $past(
      epoch
  ) &&
  `ARD_OPB_NOW(op_data)
  == $past(
      now_us
  ))
  else $error("ard_slot: epoch or time stamp differs from the slot's inputs");

  a_flush_flip :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && op_is_flush |->
  `ARD_OPB_FMARK(op_data)
  == !$past(
      fmark
  ) &&
  `ARD_OPB_FRULE(op_data)
  == $past(
      hcmd_rule
  ))
  else $error("ard_slot: flush operation does not flip the mark");

  a_flush_follow :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && op_valid && !op_is_flush && $past(
      op_is_flush
  ) |->
  `ARD_OPB_FMARK(op_data)
  == $past(
      `ARD_OPB_FMARK(op_data)
  ) &&
  `ARD_OPB_FRULE(op_data)
  == $past(
      `ARD_OPB_FRULE(op_data)
  ))
  else $error("ard_slot: operation after a flush misses the new mark");

  a_flush_stamp :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && op_valid && !op_is_flush && !$past(
      op_is_flush
  ) |->
  `ARD_OPB_FMARK(op_data)
  == $past(
      fmark
  ) &&
  `ARD_OPB_FRULE(op_data)
  == $past(
      flush_rule
  ))
  else $error("ard_slot: flush stamps differ from the slot's inputs");

  // Key queues against the reference
  // Compare from the first edge out of reset, where the reference registers
  // and the unit's outputs both hold their reset values
  a_pkt_expected :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) op_is_pkt == expect_pkt_reg)
  else
    $error(
        "ard_slot: packet operation %0d, reference %0d",
        $sampled(
            op_is_pkt
        ),
        $sampled(
            expect_pkt_reg
        )
    );

  a_pkt_key :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) op_is_pkt && expect_pkt_reg |-> op_port == expect_port_reg &&
  `ARD_OPB_KEY(op_data)
  == expect_key_reg)
  else $error("ard_slot: port %0d key out of order", op_port);

  a_overrun_expected :
  assert property (@(posedge clk) disable iff (!$sampled(aresetn)) ovr_valid == expect_ovr_reg)
  else $error("ard_slot: overrun %b, reference %b", $sampled(ovr_valid), $sampled(expect_ovr_reg));

  a_overrun_seq0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) ovr_valid[0] |-> ovr_seq[0+:SEQ_W] == expect_seq_reg[0])
  else $error("ard_slot: port 0 overrun carries the wrong sequence number");

  a_overrun_seq1 :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) ovr_valid[1] |-> ovr_seq[SEQ_W+:SEQ_W] == expect_seq_reg[1])
  else $error("ard_slot: port 1 overrun carries the wrong sequence number");

  // Coverage
  c_overrun0 :
  cover property (@(posedge clk) disable iff (!$sampled(aresetn)) ovr_valid[0]);

  c_full_pop_push :
  cover property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) slot == `ARD_SLOT_PORT0 && queue0.size() == QUEUE_DEPTH && key0_valid);

  c_host_back_to_back :
  cover property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) hcmd_ready ##(3*HOST_SPACING) hcmd_ready);

  c_flush_then_packet :
  cover property (@(posedge clk) disable iff (!$sampled(aresetn)) op_is_flush ##1 op_is_pkt);

endmodule
