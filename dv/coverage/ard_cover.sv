// Top-level cover points

module ard_cover (
    input logic aclk,
    input logic aresetn,
    input logic epoch,
    input logic classify_busy,
    input logic ftab_packet,
    input logic ftab_epoch,
    input logic m_axis0_tvalid,
    input logic m_axis1_tvalid,
    input logic m_axis_log_tvalid
);

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Commits with packets in flight
  cp_commit_flip_inflight :
  cover property ($changed(epoch) && classify_busy);
  cp_commit_old_epoch_ftab :
  cover property (ftab_packet && ftab_epoch != epoch);

  // Both ports and the log at once
  cp_top_both_ports_out :
  cover property (m_axis0_tvalid && m_axis1_tvalid);
  cp_top_log_with_traffic :
  cover property (m_axis_log_tvalid && (m_axis0_tvalid || m_axis1_tvalid));

endmodule
