// Control port cover points

`include "ard_defs.vh"

module ard_cover_ctl (
    input logic aclk,
    input logic aresetn,
    input logic tbl_refused_commit,
    input logic tbl_refused_active,
    input logic tbl_stall,
    input logic cmd_push_refused,
    input logic cpl_full,
    input logic cmd_held_cpl_full,
    input logic commit_behind_flush,
    input logic commit_waits_reval,
    input logic commit_waits_init,
    input logic cpl_error,
    input logic write_slverr,
    input logic read_slverr,
    input logic irq
);

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Table window
  cp_tbl_refused_commit :
  cover property (tbl_refused_commit);
  cp_tbl_refused_active :
  cover property (tbl_refused_active);
  cp_tbl_stall :
  cover property (tbl_stall);

  // Command and completion queues
  cp_cmd_push_refused :
  cover property (cmd_push_refused);
  cp_cpl_full :
  cover property (cpl_full);
  cp_cmd_held_cpl_full :
  cover property (cmd_held_cpl_full);
  cp_cmd_error :
  cover property (cpl_error);

  // Commit sequencing
  cp_commit_behind_flush :
  cover property (commit_behind_flush);
  cp_commit_waits_reval :
  cover property (commit_waits_reval);
  cp_commit_waits_init :
  cover property (commit_waits_init);

  // Register port errors and the interrupt
  cp_axil_write_slverr :
  cover property (write_slverr);
  cp_axil_read_slverr :
  cover property (read_slverr);
  cp_irq_raised :
  cover property (irq);

endmodule
