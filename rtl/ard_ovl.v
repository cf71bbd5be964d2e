// Overlay rules and merge

`include "ard_defs.vh"

module ard_ovl #(
    parameter RULES = `ARD_OVL_RULES
) (
    input wire aclk,
    input wire aresetn,

    input wire                  op_valid,
    input wire [`ARD_OPB_W-1:0] op_data,

    input wire                       rfc_valid,
    input wire                       rfc_match,
    input wire [     `ARD_ACT_W-1:0] rfc_action,
    input wire [`ARD_RFC_RULE_W-1:0] rfc_rule,

    input wire [`ARD_ACT_W-1:0] default_action,

    input wire                       ovl_we,
    input wire [ `ARD_OVL_IDX_W-1:0] ovl_index,
    input wire [`ARD_OVL_RULE_W-1:0] ovl_wrule,

    input  wire [ `ARD_OVL_IDX_W-1:0] ovl_rd_index,
    output reg  [`ARD_OVL_RULE_W-1:0] ovl_rd_rule,

    output wire                  cls_valid,
    output wire [`ARD_CLS_W-1:0] cls_data
);

  localparam SLOTS = `ARD_OVL_RULES;
  localparam IDX_W = `ARD_OVL_IDX_W;
  localparam PRIO_W = `ARD_RFC_RULE_W;

  // Minimum tree candidate: {valid, prio, action, slot}
  localparam CAND_SLOT_LSB = 0;
  localparam CAND_ACT_LSB = IDX_W;
  localparam CAND_PRIO_LSB = CAND_ACT_LSB + `ARD_ACT_W;
  localparam CAND_VALID_BIT = CAND_PRIO_LSB + PRIO_W;
  localparam CAND_W = CAND_VALID_BIT + 1;

  // Stage numbers count cycles after the slot cycle
  localparam TREE_STAGES = 4;
  localparam TREE_LEVELS_PER_STAGE = 2;
  localparam WINNER_STAGE = 2 + TREE_STAGES;
  localparam WINNER_DELAY = `ARD_RFC_LAT - WINNER_STAGE;

  // Tree stage inputs, stage s from candidate tree_offset(s)
  function integer tree_offset;
    input integer tree_stage;
    integer index;
    begin
      tree_offset = 0;
      for (index = 0; index < tree_stage; index = index + 1) begin
        tree_offset = tree_offset + (SLOTS >> (TREE_LEVELS_PER_STAGE * index));
      end
    end
  endfunction

  localparam TREE_BUS_COUNT = tree_offset(TREE_STAGES) + 1;

  // Packet fields, stage 1
  reg                              pkt_valid_s1_reg;
  reg  [          `ARD_LINE_W-1:0] pkt_src_line_s1_reg;
  reg  [          `ARD_LINE_W-1:0] pkt_dst_line_s1_reg;
  reg  [                     15:0] pkt_sport_s1_reg;
  reg  [                     15:0] pkt_dport_s1_reg;
  reg  [                      7:0] pkt_proto_s1_reg;
  reg                              pkt_frag_s1_reg;

  // Field hits, stage 2
  reg                              pkt_valid_s2_reg;
  wire [                RULES-1:0] src_hit;
  wire [                RULES-1:0] dst_hit;
  wire [                RULES-1:0] sport_hit;
  wire [                RULES-1:0] dport_hit;
  wire [                RULES-1:0] proto_hit;
  wire [                RULES-1:0] rule_hit;

  // Minimum tree
  wire [            TREE_STAGES:0] tree_valid;
  wire [CAND_W*TREE_BUS_COUNT-1:0] tree_bus;

  // Write staggering
  reg                              field_we_reg;
  reg  [                IDX_W-1:0] field_index_reg;
  reg  [      `ARD_OVL_RULE_W-1:0] field_rule_reg;
  reg                              order_we_reg;
  reg  [                IDX_W-1:0] order_index_reg;
  reg  [               PRIO_W-1:0] order_prio_reg;
  reg  [           `ARD_ACT_W-1:0] order_act_reg;

  // Read back
  reg  [                IDX_W-1:0] rd_index_reg;
  wire [      `ARD_OVL_RULE_W-1:0] rule_store                                  [       0:SLOTS-1];

  // Winner delay and merge
  reg  [         WINNER_DELAY-1:0] winner_valid_reg;
  reg  [               CAND_W-1:0] winner_reg                                  [0:WINNER_DELAY-1];
  reg                              merge_valid_reg;
  reg  [               CAND_W-1:0] merge_winner_reg;
  reg                              merge_rfc_hit_reg;
  reg  [           `ARD_ACT_W-1:0] merge_rfc_action_reg;
  reg  [      `ARD_RFC_RULE_W-1:0] merge_rfc_rule_reg;
  wire [          `ARD_RULE_W-1:0] ovl_rule_id;
  wire [          `ARD_RULE_W-1:0] rfc_rule_id;
  wire                             ovl_wins;
  wire                             rfc_wins;
  reg                              cls_valid_reg;
  reg  [           `ARD_CLS_W-1:0] cls_data_reg;
  wire [           `ARD_CLS_W-1:0] cls_data_next;

  // Only the key is read here
  wire [           `ARD_KEY_W-1:0] op_key = `ARD_OPB_KEY(op_data);
  wire                             unused_op_fields = &{1'b0, op_data, op_key};

  // Capture the packet fields
  always @(posedge aclk) begin
    if (!aresetn) begin
      pkt_valid_s1_reg <= 1'b0;
      pkt_valid_s2_reg <= 1'b0;
    end else begin
      pkt_valid_s1_reg <= op_valid;
      pkt_valid_s2_reg <= pkt_valid_s1_reg;
    end
  end

  always @(posedge aclk) begin
    pkt_src_line_s1_reg <= {`ARD_KEY_FAM(op_key), `ARD_KEY_SRC(op_key)};
    pkt_dst_line_s1_reg <= {`ARD_KEY_FAM(op_key), `ARD_KEY_DST(op_key)};
    pkt_sport_s1_reg    <= `ARD_KEY_SPORT(op_key);
    pkt_dport_s1_reg    <= `ARD_KEY_DPORT(op_key);
    pkt_proto_s1_reg    <= `ARD_KEY_PROTO(op_key);
    pkt_frag_s1_reg     <= `ARD_KEY_FRAG(op_key);
  end

  // Stagger a rule write so that each stage changes when the packets of
  // the write slot reach it. The compare fields are read in stage 1 and the
  // priority and action in stage 2.
  always @(posedge aclk) begin
    if (!aresetn) begin
      field_we_reg <= 1'b0;
      order_we_reg <= 1'b0;
    end else begin
      field_we_reg <= ovl_we;
      order_we_reg <= field_we_reg;
    end
  end

  always @(posedge aclk) begin
    field_index_reg <= ovl_index;
    field_rule_reg  <= ovl_wrule;
    order_index_reg <= field_index_reg;
    order_prio_reg  <= field_rule_reg[`ARD_OVR_PRIO_LSB+:PRIO_W];
    order_act_reg   <= field_rule_reg[`ARD_OVR_ACT_LSB+:`ARD_ACT_W];
  end

  // Rule slots. A build with fewer RULES keeps the full minimum tree and
  // feeds it invalid candidates from the missing slots, so the pipeline depth
  // stays the same.
  genvar slot;
  generate
    for (slot = 0; slot < RULES; slot = slot + 1) begin : g_slot
      localparam [IDX_W-1:0] SLOT_INDEX = slot;

      wire [`ARD_OVL_RULE_W-1:0] rule;
      wire [         PRIO_W-1:0] prio;
      wire [     `ARD_ACT_W-1:0] act;

      ard_ovl_match u_match (
          .aclk         (aclk),
          .aresetn      (aresetn),
          .field_we     (field_we_reg && field_index_reg == SLOT_INDEX),
          .field_rule   (field_rule_reg),
          .order_we     (order_we_reg && order_index_reg == SLOT_INDEX),
          .order_prio   (order_prio_reg),
          .order_act    (order_act_reg),
          .pkt_src_line (pkt_src_line_s1_reg),
          .pkt_dst_line (pkt_dst_line_s1_reg),
          .pkt_sport    (pkt_sport_s1_reg),
          .pkt_dport    (pkt_dport_s1_reg),
          .pkt_proto    (pkt_proto_s1_reg),
          .pkt_frag     (pkt_frag_s1_reg),
          .src_hit_reg  (src_hit[slot]),
          .dst_hit_reg  (dst_hit[slot]),
          .sport_hit_reg(sport_hit[slot]),
          .dport_hit_reg(dport_hit[slot]),
          .proto_hit_reg(proto_hit[slot]),
          .prio_reg     (prio),
          .act_reg      (act),
          .rule         (rule)
      );

      assign rule_hit[slot] = src_hit[slot] & dst_hit[slot] & sport_hit[slot] &
          dport_hit[slot] & proto_hit[slot];
      assign tree_bus[slot*CAND_W+:CAND_W] = {rule_hit[slot], prio, act, SLOT_INDEX};
      assign rule_store[slot] = rule;
    end

    for (slot = RULES; slot < SLOTS; slot = slot + 1) begin : g_absent
      assign tree_bus[slot*CAND_W+:CAND_W] = {CAND_W{1'b0}};
      assign rule_store[slot] = {`ARD_OVL_RULE_W{1'b0}};
    end
  endgenerate

  // Find the smallest (priority, slot), two tree levels a stage
  assign tree_valid[0] = pkt_valid_s2_reg;

  genvar stage;
  generate
    for (stage = 0; stage < TREE_STAGES; stage = stage + 1) begin : g_tree
      localparam IN_COUNT = SLOTS >> (TREE_LEVELS_PER_STAGE * stage);
      localparam OUT_COUNT = IN_COUNT >> TREE_LEVELS_PER_STAGE;
      localparam IN_LSB = CAND_W * tree_offset(stage);
      localparam OUT_LSB = CAND_W * tree_offset(stage + 1);

      ard_ovl_min #(
          .IN_COUNT(IN_COUNT),
          .CAND_W  (CAND_W),
          .PRIO_LSB(CAND_PRIO_LSB),
          .PRIO_W  (PRIO_W)
      ) u_min (
          .aclk         (aclk),
          .aresetn      (aresetn),
          .in_valid     (tree_valid[stage]),
          .in_cand      (tree_bus[IN_LSB+:CAND_W*IN_COUNT]),
          .out_valid_reg(tree_valid[stage+1]),
          .out_cand_reg (tree_bus[OUT_LSB+:CAND_W*OUT_COUNT])
      );
    end
  endgenerate

  // Carry the winner to the merge stage
  always @(posedge aclk) begin
    if (!aresetn) begin
      winner_valid_reg <= {WINNER_DELAY{1'b0}};
    end else begin
      winner_valid_reg <= {winner_valid_reg[WINNER_DELAY-2:0], tree_valid[TREE_STAGES]};
    end
  end

  integer delay;
  always @(posedge aclk) begin
    winner_reg[0] <= tree_bus[CAND_W*tree_offset(TREE_STAGES)+:CAND_W];
    for (delay = 1; delay < WINNER_DELAY; delay = delay + 1) begin
      winner_reg[delay] <= winner_reg[delay-1];
    end
  end

  // Capture the RFC result beside the winner
  always @(posedge aclk) begin
    if (!aresetn) begin
      merge_valid_reg <= 1'b0;
      cls_valid_reg   <= 1'b0;
    end else begin
      merge_valid_reg <= winner_valid_reg[WINNER_DELAY-1];
      cls_valid_reg   <= merge_valid_reg;
    end
  end

  always @(posedge aclk) begin
    merge_winner_reg     <= winner_reg[WINNER_DELAY-1];
    merge_rfc_hit_reg    <= rfc_valid && rfc_match;
    merge_rfc_action_reg <= rfc_action;
    merge_rfc_rule_reg   <= rfc_rule;
  end

  // Merge with the RFC result. An overlay rule of priority p ranks just
  // before RFC rule p.
  assign ovl_rule_id = `ARD_OVL_BASE +
      {{(`ARD_RULE_W - IDX_W) {1'b0}}, merge_winner_reg[CAND_SLOT_LSB+:IDX_W]};
  assign rfc_rule_id = {{(`ARD_RULE_W - `ARD_RFC_RULE_W) {1'b0}}, merge_rfc_rule_reg};
  assign ovl_wins = merge_winner_reg[CAND_VALID_BIT] &&
      (!merge_rfc_hit_reg || merge_winner_reg[CAND_PRIO_LSB+:PRIO_W] <= merge_rfc_rule_reg);
  assign rfc_wins = merge_rfc_hit_reg && !ovl_wins;

  assign cls_data_next[`ARD_CLS_MATCH_LSB] = ovl_wins || rfc_wins;
  assign cls_data_next[`ARD_CLS_ACT_LSB+:`ARD_ACT_W] =
      ovl_wins ? merge_winner_reg[CAND_ACT_LSB+:`ARD_ACT_W] :
      rfc_wins ? merge_rfc_action_reg : default_action;
  assign cls_data_next[`ARD_CLS_RULE_LSB+:`ARD_RULE_W] =
      ovl_wins ? ovl_rule_id : rfc_wins ? rfc_rule_id : `ARD_RULE_NONE;

  always @(posedge aclk) begin
    cls_data_reg <= cls_data_next;
  end

  assign cls_valid = cls_valid_reg;
  assign cls_data  = cls_data_reg;

  // Read back a slot two cycles after the index
  always @(posedge aclk) begin
    rd_index_reg <= ovl_rd_index;
    ovl_rd_rule  <= rule_store[rd_index_reg];
  end

endmodule
