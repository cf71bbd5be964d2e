// Label unit checker bindings

bind ard_label ard_label_chk u_label_chk (
    .aclk     (aclk),
    .aresetn  (aresetn),
    .op_valid (op_valid),
    .op_data  (op_data),
    .tbl_req  (tbl_req),
    .tbl_we   (tbl_we),
    .tbl_bank (tbl_bank),
    .tbl_id   (tbl_id),
    .tbl_addr (tbl_addr),
    .tbl_wdata(tbl_wdata),
    .tbl_ack  (tbl_ack),
    .tbl_rdata(tbl_rdata),
    .lbl_valid(lbl_valid),
    .src_busy (lane_busy[0]),
    .dst_busy (lane_busy[1])
);

bind ard_label_level ard_label_level_chk u_level_chk (
    .clk         (clk),
    .aresetn     (aresetn),
    .in_valid    (in_valid),
    .host_en     (host_en),
    .host_we     (host_we),
    .packet_en   (packet_en),
    .host_bank_en(host_bank_en)
);
