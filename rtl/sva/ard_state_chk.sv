// Flow verdict and state function checker

`include "ard_defs.vh"

module ard_state_chk (
    input logic                  aclk,
    input logic                  aresetn,
    input logic                  op_pkt,
    input logic                  op_insert,
    input logic                  op_query,
    input logic                  op_delete,
    input logic [`ARD_ACT_W-1:0] action,
    input logic                  hit,
    input logic                  wr_update,
    input logic                  wr_new,
    input logic                  wr_host,
    input logic                  wr_remove,
    input logic                  wr_place,
    input logic                  refresh,
    input logic                  set_gen,
    input logic                  vd_fwd,
    input logic [`ARD_RSN_W-1:0] vd_reason,
    input logic [ `ARD_CS_W-1:0] host_status,
    input logic                  st_out_of_state,
    input logic                  st_insert,
    input logic                  st_remove
);

  logic forward_reason;
  logic drop_reason;

  assign forward_reason = vd_reason == `ARD_RSN_FWD_RULE || vd_reason == `ARD_RSN_FWD_FLOW ||
      vd_reason == `ARD_RSN_FWD_STATELESS;
  assign drop_reason = vd_reason == `ARD_RSN_DENY_RULE || vd_reason == `ARD_RSN_NO_ENTRY ||
      vd_reason == `ARD_RSN_OUT_OF_STATE || vd_reason == `ARD_RSN_REVALIDATE ||
      vd_reason == `ARD_RSN_DEFAULT || vd_reason == `ARD_RSN_PROXY ||
      vd_reason == `ARD_RSN_COOKIE;

  // One operation kind, one kind of table write
  a_one_op :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) $onehot0(
      {op_pkt, op_insert, op_query, op_delete}
  ))
  else $error("ard_state: more than one operation kind");

  a_one_write :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) $onehot0(
      {wr_update, wr_new, wr_host, wr_remove}
  ))
  else $error("ard_state: more than one kind of table write");

  // Placement only for a new key, updates and removals only on a hit
  a_place_miss :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) wr_place |-> (wr_new || wr_host) && !hit)
  else $error("ard_state: placement without a new entry or on a hit");

  a_change_hit :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) wr_update || wr_remove || refresh || set_gen |-> hit)
  else $error("ard_state: entry change without a hit");

  a_refresh_update :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) refresh || set_gen |-> wr_update)
  else $error("ard_state: SEEN or GEN written without an update");

  // A dropped packet changes no entry, except by a failed revalidation or a proxy row
  a_drop_untouched :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) op_pkt && !vd_fwd && vd_reason != `ARD_RSN_PROXY |-> !wr_update && !wr_new && !wr_host &&
      (!wr_remove || vd_reason == `ARD_RSN_REVALIDATE))
  else $error("ard_state: dropped packet with reason %0d changed the table", vd_reason);

  // Reasons that fix the forward bit
  a_reason_forward :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) op_pkt && forward_reason |-> vd_fwd)
  else $error("ard_state: reason %0d dropped", vd_reason);

  a_reason_drop :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) op_pkt && drop_reason |-> !vd_fwd)
  else $error("ard_state: reason %0d forwarded", vd_reason);

  // Statistics follow the writes
  a_insert_count :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) st_insert == wr_place)
  else $error("ard_state: INSERT %0b with placement %0b", st_insert, wr_place);

  a_remove_count :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) st_remove == wr_remove)
  else $error("ard_state: REMOVE %0b with removal %0b", st_remove, wr_remove);

  a_out_of_state :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) st_out_of_state |-> op_pkt && hit && !wr_update && !wr_remove &&
      (action == `ARD_ACT_ALLOW) == vd_fwd)
  else $error("ard_state: rejected packet changed the entry or took the wrong verdict");

  // Host results
  a_host_status :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) op_insert || op_query || op_delete |-> host_status != `ARD_CS_REFUSED)
  else $error("ard_state: host operation answered REFUSED");

  a_host_exists :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) op_insert && host_status == `ARD_CS_EXISTS |-> hit && wr_host && !wr_place)
  else $error("ard_state: EXISTS without rewriting the entry found");

  // Coverage
  c_revalidate_remove :
  cover property (@(posedge aclk) aresetn && op_pkt && wr_remove && !vd_fwd);

  c_restart :
  cover property (@(posedge aclk) aresetn && op_pkt && wr_new && hit);

endmodule
