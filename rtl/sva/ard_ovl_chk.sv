// Overlay checker

`include "ard_defs.vh"
`include "sva/ard_since_reset.svh"

module ard_ovl_chk (
    input logic aclk,
    input logic aresetn,

    input logic                       op_valid,
    input logic                       rfc_valid,
    input logic                       rfc_match,
    input logic [     `ARD_ACT_W-1:0] rfc_action,
    input logic [`ARD_RFC_RULE_W-1:0] rfc_rule,
    input logic [     `ARD_ACT_W-1:0] default_action,
    input logic                       ovl_we,
    input logic                       cls_valid,
    input logic [     `ARD_CLS_W-1:0] cls_data
);

  logic                          match;
  logic        [ `ARD_ACT_W-1:0] act;
  logic        [`ARD_RULE_W-1:0] rule;
  int unsigned                   since_reset;
  logic        [ `ARD_CLS_LAT:1] op_valid_history;

  assign match = cls_data[`ARD_CLS_MATCH_LSB];
  assign act   = cls_data[`ARD_CLS_ACT_LSB+:`ARD_ACT_W];
  assign rule  = cls_data[`ARD_CLS_RULE_LSB+:`ARD_RULE_W];

  // Bit k holds op_valid of k cycles ago, cleared in reset
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      op_valid_history <= '0;
    end else begin
      op_valid_history <= {op_valid_history[`ARD_CLS_LAT-1:1], op_valid};
    end
  end

  // Count cycles since reset for the results that read inputs two cycles back
  `ARD_COUNT_SINCE_RESET(since_reset, aclk, aresetn, 2)

  // Latencies
  a_cls_latency :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) cls_valid == op_valid_history[`ARD_CLS_LAT])
  else $error("ard_ovl: cls_valid is not op_valid delayed by %0d cycles", `ARD_CLS_LAT);

  a_rfc_latency :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) rfc_valid |-> op_valid_history[`ARD_RFC_LAT])
  else $error("ard_ovl: RFC result without an operation %0d cycles earlier", `ARD_RFC_LAT);

  // Result words
  a_no_match :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 2 && cls_valid && !match |-> rule == `ARD_RULE_NONE && act == $past(
      default_action
  ) && !$past(
      rfc_valid && rfc_match, 2
  ))
  else $error("ard_ovl: bad no-match result %h", cls_data);

  a_rule_range :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) cls_valid && match |-> rule < `ARD_NUM_RULES)
  else $error("ard_ovl: rule id %0d out of range", rule);

  a_rfc_winner :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 2 && cls_valid && match && rule < `ARD_RFC_RULES |-> $past(
      rfc_valid && rfc_match, 2
  ) && rule == {1'b0, $past(
      rfc_rule, 2
  )} && act == $past(
      rfc_action, 2
  ))
  else $error("ard_ovl: RFC winner %0d does not match the RFC result", rule);

  // Coverage
  c_overlay_wins :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 2 && cls_valid && match && rule >= `ARD_OVL_BASE && $past(
      rfc_valid && rfc_match, 2
  ));

  c_write_under_traffic :
  cover property (@(posedge aclk) disable iff (!$sampled(aresetn)) ovl_we && op_valid);

endmodule
