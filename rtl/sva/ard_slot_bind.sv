// Slot rotation checker binding

bind ard_slot ard_slot_chk u_ard_slot_chk (
    .clk         (aclk),
    .aresetn     (aresetn),
    .slot        (slot_reg),
    .key0_valid  (key0_valid),
    .key0_data   (key0_data),
    .key1_valid  (key1_valid),
    .key1_data   (key1_data),
    .epoch       (epoch),
    .now_us      (now_us),
    .fmark       (fmark),
    .flush_rule  (flush_rule),
    .scan_index  (scan_index),
    .scan_take   (scan_take),
    .scan_enable (scan_enable),
    .hcmd_valid  (hcmd_valid),
    .hcmd_ready  (hcmd_ready),
    .hcmd_kind   (hcmd_kind),
    .hcmd_key    (hcmd_key),
    .hcmd_state  (hcmd_state),
    .hcmd_timeout(hcmd_timeout),
    .hcmd_rule   (hcmd_rule),
    .op_valid    (op_valid),
    .op_data     (op_data),
    .ovr_valid   (ovr_valid),
    .ovr_seq     (ovr_seq)
);
