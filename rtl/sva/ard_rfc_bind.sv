// RFC unit checker bindings

bind ard_rfc ard_rfc_chk u_rfc_chk (
    .aclk      (aclk),
    .aresetn   (aresetn),
    .op_valid  (op_valid),
    .op_data   (op_data),
    .lbl_valid (lbl_valid),
    .tbl_req   (tbl_req),
    .tbl_we    (tbl_we),
    .tbl_bank  (tbl_bank),
    .tbl_id    (tbl_id),
    .tbl_addr  (tbl_addr),
    .tbl_wdata (tbl_wdata),
    .tbl_ack   (tbl_ack),
    .tbl_rdata (tbl_rdata),
    .rfc_valid (rfc_valid),
    .rfc_match (rfc_match),
    .sport_busy(u_sport.busy),
    .dport_busy(u_dport.busy),
    .proto_busy(u_proto.busy),
    .t1_busy   (u_t1.busy),
    .t2_busy   (u_t2.busy),
    .t3_busy   (u_t3.busy)
);

bind ard_rfc_table ard_rfc_table_chk u_table_chk (
    .clk         (clk),
    .packet_en   (packet_en),
    .host_bank_en(host_bank_en)
);
