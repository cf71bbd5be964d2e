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
