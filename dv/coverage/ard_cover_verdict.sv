// Verdict, counter and log cover points

`include "ard_defs.vh"

module ard_cover_verdict (
    input logic                  aclk,
    input logic                  aresetn,
    input logic                  exit0_first,
    input logic [`ARD_RSN_W-1:0] exit0_reason,
    input logic                  exit1_first,
    input logic [`ARD_RSN_W-1:0] exit1_reason,
    input logic                  log_drop,
    input logic                  log_stalled,
    input logic                  cnt_read_waits,
    input logic                  cnt_read_forwarded,
    input logic                  cnt_update_forwarded,
    input logic                  cnt_sweep_with_update
);

  logic [11:0] reason_seen;

  // Mark the reasons of the packets leaving in this cycle
  always_comb begin
    for (int code = 0; code < 12; code++) begin
      reason_seen[code] = (exit0_first && exit0_reason == `ARD_RSN_W'(code)) ||
          (exit1_first && exit1_reason == `ARD_RSN_W'(code));
    end
  end

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Verdict reasons at the port outputs
  cp_reason_fwd_rule :
  cover property (reason_seen[`ARD_RSN_FWD_RULE]);
  cp_reason_fwd_flow :
  cover property (reason_seen[`ARD_RSN_FWD_FLOW]);
  cp_reason_fwd_stateless :
  cover property (reason_seen[`ARD_RSN_FWD_STATELESS]);
  cp_reason_deny_rule :
  cover property (reason_seen[`ARD_RSN_DENY_RULE]);
  cp_reason_exception :
  cover property (reason_seen[`ARD_RSN_EXCEPTION]);
  cp_reason_no_policy :
  cover property (reason_seen[`ARD_RSN_NO_POLICY]);
  cp_reason_no_entry :
  cover property (reason_seen[`ARD_RSN_NO_ENTRY]);
  cp_reason_out_of_state :
  cover property (reason_seen[`ARD_RSN_OUT_OF_STATE]);
  cp_reason_collision :
  cover property (reason_seen[`ARD_RSN_COLLISION]);
  cp_reason_overrun :
  cover property (reason_seen[`ARD_RSN_OVERRUN]);
  cp_reason_revalidate :
  cover property (reason_seen[`ARD_RSN_REVALIDATE]);
  cp_reason_default :
  cover property (reason_seen[`ARD_RSN_DEFAULT]);

  // Drop log
  cp_log_overflow :
  cover property (log_drop);
  cp_log_backpressure :
  cover property (log_stalled);

  // Counter pipeline
  cp_cnt_read_update_pending :
  cover property (cnt_read_waits);
  cp_cnt_read_forwarded :
  cover property (cnt_read_forwarded);
  cp_cnt_update_forwarded :
  cover property (cnt_update_forwarded);
  cp_cnt_sweep_with_update :
  cover property (cnt_sweep_with_update);

endmodule
