// Table window fill checks

`include "ard_defs.vh"

module tb_ctl_tbl;

  localparam int WATCHDOG_CYCLES = 2000;
  localparam int FILL_START = 10;
  localparam int FILL_COUNT = 5;

  // Word addresses of the AXI4-Lite byte offsets, as the window sees them
  localparam logic [9:0] WORD_SEL = 10'h020;
  localparam logic [9:0] WORD_ADDR = 10'h021;
  localparam logic [9:0] WORD_COUNT = 10'h022;
  localparam logic [9:0] WORD_CMD = 10'h023;
  localparam logic [9:0] WORD_DATA = 10'h040;

  int write_errors = 0;
  int writes = 0;
  int unsigned next_addr = FILL_START;

  logic busy;
  logic tbl_req;
  logic tbl_we;
  logic tbl_bank;
  logic [`ARD_TBL_W-1:0] tbl_id;
  logic [`ARD_TBL_ADDR_W-1:0] tbl_addr;
  logic [`ARD_TBL_DATA_W-1:0] tbl_wdata;
  logic rfc_tbl_ack = 1'b0;

  `include "tb_ctl_port.svh"

  ard_ctl_tbl u_dut (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .wr_en         (wr_en),
      .wr_word       (wr_word),
      .wr_data       (wr_data),
      .wr_done       (wr_done),
      .wr_error      (wr_error),
      .rd_word       (rd_word),
      .rd_data       (rd_data),
      .active_epoch  (1'b0),
      .commit_pending(1'b0),
      .busy          (busy),
      .tbl_req       (tbl_req),
      .tbl_we        (tbl_we),
      .tbl_bank      (tbl_bank),
      .tbl_id        (tbl_id),
      .tbl_addr      (tbl_addr),
      .tbl_wdata     (tbl_wdata),
      .lbl_tbl_ack   (1'b0),
      .lbl_tbl_rdata ('0),
      .rfc_tbl_ack   (rfc_tbl_ack),
      .rfc_tbl_rdata ('0)
  );

  // Acknowledge every other cycle of a request, as the RFC unit can
  always @(posedge aclk) rfc_tbl_ack <= tbl_req && !rfc_tbl_ack;

  // Check each written entry against the next address of the fill
  always @(posedge aclk) begin
    if (tbl_req && rfc_tbl_ack) begin
      writes <= writes + 1;
      next_addr <= next_addr + 1;
      if (!tbl_we || tbl_addr != `ARD_TBL_ADDR_W'(next_addr) || tbl_wdata[31:0] != 32'h5a5a_0001)
      begin
        $error("tb_ctl_tbl: write %0d: we %0b, address %0d, data %08h, expected address %0d",
               writes, tbl_we, tbl_addr, tbl_wdata[31:0], next_addr);
        write_errors <= write_errors + 1;
      end
    end
  end

  // Hold a write until the window takes it at the next edge
  task automatic write_word(logic [9:0] word, logic [31:0] data);
    @(negedge aclk);
    wr_en   = 1'b1;
    wr_word = word;
    wr_data = data;
    #0;
    while (!wr_done) @(negedge aclk);
    @(negedge aclk);
    wr_en = 1'b0;
  endtask

  initial begin
    leave_reset();

    // Fill five entries of a phase-0 table in the shadow bank
    write_word(WORD_DATA, 32'h5a5a_0001);
    write_word(WORD_SEL, {23'd0, 1'b1, 4'd0, `ARD_T_PH0_SPORT});
    write_word(WORD_ADDR, FILL_START);
    write_word(WORD_COUNT, FILL_COUNT);
    write_word(WORD_CMD, 32'd1);

    // Expect the window idle after exactly the filled entries
    repeat (4 * FILL_COUNT + 4) @(negedge aclk);
    if (busy || writes != FILL_COUNT) begin
      $error("tb_ctl_tbl: busy %0b after %0d writes, expected idle after %0d", busy, writes,
             FILL_COUNT);
      errors++;
    end
    repeat (10) @(negedge aclk);
    if (writes != FILL_COUNT) begin
      $error("tb_ctl_tbl: %0d writes, expected %0d", writes, FILL_COUNT);
      errors++;
    end

    errors += write_errors;
    if (errors != 0) $fatal(1, "tb_ctl_tbl: %0d errors", errors);
    $display("tb_ctl_tbl: fill of %0d entries passed after %0d cycles", FILL_COUNT, cycle);
    $finish;
  end

endmodule
