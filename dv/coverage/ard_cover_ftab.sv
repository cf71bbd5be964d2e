// Flow table and state machine cover points

`include "ard_defs.vh"

module ard_cover_ftab #(
    parameter int WAYS = `ARD_FT_WAYS
) (
    input logic aclk,
    input logic aresetn,

    // Update stage and the operation one ahead
    input logic                        u_valid,
    input logic                        u_port,
    input logic                        u_syn,
    input logic                        u_ack,
    input logic                        u_seq_wrap,
    input logic [                31:0] u_now,
    input logic [4*WAYS*`ARD_FE_W-1:0] u_view,
    input logic [          4*WAYS-1:0] u_key_equal,
    input logic                        fwd_bucket,
    input logic                        fwd_flow,
    input logic                        ahead_created,
    input logic                        ahead_scan_bucket,

    // Earlier stages
    input logic              fwd_two_ahead,
    input logic              f4_valid,
    input logic [4*WAYS-1:0] f4_key_equal,
    input logic [4*WAYS-1:0] f4_live,
    input logic [4*WAYS-1:0] f4_live_ahead,

    // State machine
    input logic                 st_pkt,
    input logic                 st_insert,
    input logic                 st_query,
    input logic                 st_delete,
    input logic                 st_hit,
    input logic                 st_tcp,
    input logic                 st_udp,
    input logic                 st_icmp,
    input logic [`ARD_ST_W-1:0] st_hit_state,
    input logic [`ARD_ST_W-1:0] st_new_state,
    input logic                 st_update,
    input logic                 st_new,
    input logic                 st_place,
    input logic                 st_remove,
    input logic                 st_stale_remove,
    input logic                 st_set_gen,
    input logic                 st_collision,
    input logic                 st_out_of_state,
    input logic [`ARD_CS_W-1:0] st_host_status
);

  localparam int FE_W = `ARD_FE_W;
  localparam int SLOTS = 4 * WAYS;

  // Ways whose entry has outlived its timeout
  logic [SLOTS-1:0] expired;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      expired[slot] = u_view[slot*FE_W+`ARD_FE_VALID_LSB] &&
          (u_now - u_view[slot*FE_W+`ARD_FE_SEEN_LSB+:32]) > u_view[slot*FE_W+`ARD_FE_TMO_LSB+:32];
    end
  end

  // Packet hits on a TCP entry in a given state
  logic tcp_hit;
  logic tcp_remove;

  assign tcp_hit = st_pkt && st_hit && st_tcp;
  assign tcp_remove = tcp_hit && st_remove && !st_stale_remove;

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Forwarding between operations
  cp_ftab_fwd_bucket :
  cover property (u_valid && fwd_bucket);
  cp_ftab_fwd_flow :
  cover property (u_valid && fwd_flow);
  cp_ftab_fwd_two_ahead :
  cover property (f4_valid && fwd_two_ahead);
  cp_ftab_syn_synack_adjacent :
  cover property (st_pkt && u_port && u_syn && u_ack && ahead_created && st_update &&
      st_new_state == `ARD_ST_SYN_RECV);

  // Placement and expiry
  cp_ftab_all_full :
  cover property (st_collision);
  cp_ftab_insert_full :
  cover property (st_insert && st_host_status == `ARD_CS_TABLE_FULL);
  cp_ftab_expired_match :
  cover property (st_pkt && |(u_key_equal & expired));
  cp_ftab_expire_between :
  cover property (f4_valid && |(f4_key_equal & f4_live_ahead & ~f4_live));
  cp_ftab_scan_before_hit :
  cover property (st_pkt && st_hit && ahead_scan_bucket);

  // TCP transitions
  cp_tcp_new :
  cover property (st_pkt && st_tcp && st_new && st_place);
  cp_tcp_syn_sent_retransmit :
  cover property (tcp_hit && st_update && st_hit_state == `ARD_ST_SYN_SENT &&
      st_new_state == `ARD_ST_SYN_SENT);
  cp_tcp_syn_sent_to_syn_recv :
  cover property (tcp_hit && st_update && st_hit_state == `ARD_ST_SYN_SENT &&
      st_new_state == `ARD_ST_SYN_RECV);
  cp_tcp_syn_sent_reset :
  cover property (tcp_remove && st_hit_state == `ARD_ST_SYN_SENT);
  cp_tcp_syn_recv_to_established :
  cover property (tcp_hit && st_update && st_hit_state == `ARD_ST_SYN_RECV &&
      st_new_state == `ARD_ST_ESTABLISHED);
  cp_tcp_syn_recv_to_closing :
  cover property (tcp_hit && st_update && st_hit_state == `ARD_ST_SYN_RECV &&
      st_new_state == `ARD_ST_CLOSING);
  cp_tcp_syn_recv_reset :
  cover property (tcp_remove && st_hit_state == `ARD_ST_SYN_RECV);
  cp_tcp_established_to_closing :
  cover property (tcp_hit && st_update && st_hit_state == `ARD_ST_ESTABLISHED &&
      st_new_state == `ARD_ST_CLOSING);
  cp_tcp_established_reset :
  cover property (tcp_remove && st_hit_state == `ARD_ST_ESTABLISHED);
  cp_tcp_closing_to_closed :
  cover property (tcp_hit && st_update && st_hit_state == `ARD_ST_CLOSING &&
      st_new_state == `ARD_ST_CLOSED);
  cp_tcp_closing_reset :
  cover property (tcp_remove && st_hit_state == `ARD_ST_CLOSING);
  cp_tcp_closed_final_ack :
  cover property (tcp_hit && st_update && st_hit_state == `ARD_ST_CLOSED &&
      st_new_state == `ARD_ST_CLOSED);
  cp_tcp_closed_restart :
  cover property (tcp_hit && st_new && st_hit_state == `ARD_ST_CLOSED);
  cp_tcp_closed_reset :
  cover property (tcp_remove && st_hit_state == `ARD_ST_CLOSED);
  cp_tcp_seq_wrap :
  cover property (tcp_hit && st_update && u_seq_wrap);
  cp_tcp_out_of_state :
  cover property (tcp_hit && st_out_of_state);

  // UDP and ICMP pseudo-states
  cp_udp_new :
  cover property (st_pkt && st_udp && st_new && st_place);
  cp_udp_replied :
  cover property (st_pkt && st_hit && st_udp && st_update && st_hit_state == `ARD_ST_UDP_NEW &&
      st_new_state == `ARD_ST_UDP_REPLIED);
  cp_icmp_new :
  cover property (st_pkt && st_icmp && st_new && st_place);
  cp_icmp_replied :
  cover property (st_pkt && st_hit && st_icmp && st_update && st_hit_state == `ARD_ST_ICMP_NEW &&
      st_new_state == `ARD_ST_ICMP_REPLIED);

  // Revalidation after a commit
  cp_flow_revalidated :
  cover property (st_pkt && st_update && st_set_gen);
  cp_flow_revalidate_removed :
  cover property (st_pkt && st_stale_remove);

  // Host flow commands
  cp_host_insert_done :
  cover property (st_insert && st_host_status == `ARD_CS_DONE);
  cp_host_insert_exists :
  cover property (st_insert && st_host_status == `ARD_CS_EXISTS);
  cp_host_query_hit :
  cover property (st_query && st_host_status == `ARD_CS_DONE);
  cp_host_query_miss :
  cover property (st_query && st_host_status == `ARD_CS_NOT_FOUND);
  cp_host_delete_hit :
  cover property (st_delete && st_host_status == `ARD_CS_DONE);

endmodule
