// RAM checker bindings

bind ard_ram_1rw ard_ram_1rw_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ard_ram_1rw_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind ard_ram_1r1w ard_ram_1r1w_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ard_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
