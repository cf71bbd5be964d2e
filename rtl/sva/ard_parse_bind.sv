// Parser checker binding

bind ard_parse ard_parse_chk #(
    .PORT(PORT)
) u_ard_parse_chk (
    .aclk         (aclk),
    .aresetn      (aresetn),
    .s_axis_tkeep (s_axis_tkeep),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .key_valid    (key_valid),
    .key_data     (key_data),
    .track_valid  (trk_valid_reg),
    .track_open   (trk_open_reg)
);

bind ard_parse ard_parse_ext_chk #(
    .PORT(PORT)
) u_ard_parse_ext_chk (
    .aclk        (aclk),
    .aresetn     (aresetn),
    .step1_done  (u_ext.step1_done),
    .step1_onehot(u_ext.step1_onehot),
    .step1_index (u_ext.step1_index),
    .step2_done  (u_ext.p3_done_reg),
    .step2_onehot(u_ext.p3_onehot_reg),
    .step2_index (u_ext.p3_index_walk_reg),
    .step3_done  (u_ext.step3_done),
    .step3_onehot(u_ext.step3_onehot),
    .step3_index (u_ext.step3_index)
);
