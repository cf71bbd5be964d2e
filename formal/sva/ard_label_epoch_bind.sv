// Label bank checker binding

bind ard_label ard_label_epoch_chk u_ard_label_epoch_chk (
    .clk(aclk),
    .aresetn(aresetn),
    .op_valid(op_valid),
    .op_data(op_data),
    .level_busy({
      g_lane[1].u_lane.u_level4.busy,
      g_lane[1].u_lane.u_level3.busy,
      g_lane[1].u_lane.u_level2.busy,
      g_lane[1].u_lane.u_level1.busy,
      g_lane[0].u_lane.u_level4.busy,
      g_lane[0].u_lane.u_level3.busy,
      g_lane[0].u_lane.u_level2.busy,
      g_lane[0].u_lane.u_level1.busy
    }),
    .level_steer({
      g_lane[1].u_lane.u_level4.read_bank_reg,
      g_lane[1].u_lane.u_level3.read_bank_reg,
      g_lane[1].u_lane.u_level2.read_bank_reg,
      g_lane[1].u_lane.u_level1.read_bank_reg,
      g_lane[0].u_lane.u_level4.read_bank_reg,
      g_lane[0].u_lane.u_level3.read_bank_reg,
      g_lane[0].u_lane.u_level2.read_bank_reg,
      g_lane[0].u_lane.u_level1.read_bank_reg
    })
);
