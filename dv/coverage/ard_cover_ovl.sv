// Overlay cover points

`include "ard_defs.vh"

module ard_cover_ovl (
    input logic                      aclk,
    input logic                      aresetn,
    input logic                      ovl_we,
    input logic                      op_valid,
    input logic                      stage1_valid,
    input logic                      stage2_valid,
    input logic [`ARD_OVL_RULES-1:0] rule_hit,
    input logic                      merge_valid,
    input logic                      overlay_match,
    input logic                      rfc_match,
    input logic                      overlay_wins
);

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Rule writes while packets pass
  cp_ovl_write_inflight :
  cover property (ovl_we && (op_valid || stage1_valid || stage2_valid));

  // Merge with the RFC result
  cp_ovl_multi_match :
  cover property (stage2_valid && $countones(rule_hit) > 1);
  cp_ovl_wins :
  cover property (merge_valid && overlay_match && rfc_match && overlay_wins);
  cp_ovl_loses :
  cover property (merge_valid && overlay_match && rfc_match && !overlay_wins);
  cp_ovl_default :
  cover property (merge_valid && !overlay_match && !rfc_match);

endmodule
