// RFC bank checker binding

bind ard_rfc ard_rfc_epoch_chk u_ard_rfc_epoch_chk (
    .clk(aclk),
    .aresetn(aresetn),
    .op_valid(op_valid),
    .op_data(op_data),
    .table_busy({u_t3.busy, u_t2.busy, u_t1.busy, u_proto.busy, u_dport.busy, u_sport.busy}),
    .table_steer({
      u_t3.packet_bank_reg,
      u_t2.packet_bank_reg,
      u_t1.packet_bank_reg,
      u_proto.packet_bank_reg,
      u_dport.packet_bank_reg,
      u_sport.packet_bank_reg
    })
);
