// Slot rotation cover points

`include "ard_defs.vh"

module ard_cover_slot (
    input logic       aclk,
    input logic       aresetn,
    input logic [1:0] keyq_full,
    input logic [1:0] keyq_park,
    input logic [1:0] keyq_overrun,
    input logic       host_take,
    input logic       host_held,
    input logic       flush_ahead,
    input logic       op_next_valid
);

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Key queues at their limit
  cp_keyq_depth8 :
  cover property (|keyq_full);
  cp_keyq_both_depth8 :
  cover property (&keyq_full);
  cp_keyq_park :
  cover property (|keyq_park);
  cp_keyq_overrun :
  cover property (|keyq_overrun);

  // Maintenance slot use
  cp_slot_host_cmd :
  cover property (host_take);
  cp_slot_host_held :
  cover property (host_held);
  cp_slot_behind_flush :
  cover property (flush_ahead && op_next_valid);

endmodule
