// Command unit staging and insert checks

`include "ard_defs.vh"

module tb_ctl_cmd;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int RESULT_DELAY = 3;

  // Word addresses of the AXI4-Lite byte offsets, as the command unit sees them
  localparam logic [9:0] WORD_CMD_DATA = 10'(12'h300 >> 2);
  localparam logic [9:0] WORD_CMD_PUSH = 10'(12'h340 >> 2);
  localparam logic [9:0] WORD_CPL_POP = 10'(12'h354 >> 2);
  localparam logic [9:0] WORD_CPL_DATA = 10'(12'h360 >> 2);

  localparam logic [7:0] PROTO_ICMP = 8'd1;
  localparam logic [7:0] PROTO_ESP = 8'd50;
  localparam logic [7:0] PROTO_ICMPV6 = 8'd58;
  localparam logic [3:0] STATUS_DONE = 4'd0;
  localparam logic [3:0] STATUS_BAD_CMD = 4'd5;

  int issued = 0;

  logic epoch;
  logic [1:0] policy_valid;
  logic [2*`ARD_GEN_W-1:0] policy_gen;
  logic reval_start;
  logic hcmd_valid;
  logic [`ARD_OP_W-1:0] hcmd_kind;
  logic [`ARD_KEY_W-1:0] hcmd_key;
  logic [`ARD_ST_W-1:0] hcmd_state;
  logic [31:0] hcmd_timeout;
  logic [`ARD_RULE_W-1:0] hcmd_rule;
  logic hres_valid = 1'b0;
  logic cnt_clr_req;
  logic [`ARD_RULE_W-1:0] cnt_clr_rule;
  logic cnt_clr_all;
  logic commit_pending;
  logic flush_busy;
  logic cmd_full;
  logic cpl_valid;
  logic clear_busy;
  logic cpl_queued;
  logic cpl_failed;
  logic commit_done;

  `include "tb_ctl_port.svh"

  ard_ctl_cmd u_dut (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .wr_en         (wr_en),
      .wr_word       (wr_word),
      .wr_data       (wr_data),
      .wr_done       (wr_done),
      .wr_error      (wr_error),
      .rd_word       (rd_word),
      .rd_data       (rd_data),
      .init_done     (1'b1),
      .tbl_busy      (1'b0),
      .epoch         (epoch),
      .policy_valid  (policy_valid),
      .policy_gen    (policy_gen),
      .reval_start   (reval_start),
      .reval_busy    (1'b0),
      .hcmd_valid    (hcmd_valid),
      .hcmd_ready    (1'b1),
      .hcmd_kind     (hcmd_kind),
      .hcmd_key      (hcmd_key),
      .hcmd_state    (hcmd_state),
      .hcmd_timeout  (hcmd_timeout),
      .hcmd_rule     (hcmd_rule),
      .hres_valid    (hres_valid),
      .hres_status   (`ARD_CS_DONE),
      .hres_state    (hcmd_state),
      .hres_age      (32'd0),
      .hres_rule     (hcmd_rule),
      .hres_timeout  (hcmd_timeout),
      .flush_done    (1'b0),
      .cnt_clr_req   (cnt_clr_req),
      .cnt_clr_rule  (cnt_clr_rule),
      .cnt_clr_all   (cnt_clr_all),
      .cnt_clr_ack   (1'b0),
      .commit_pending(commit_pending),
      .flush_busy    (flush_busy),
      .cmd_full      (cmd_full),
      .cpl_valid     (cpl_valid),
      .clear_busy    (clear_busy),
      .cpl_queued    (cpl_queued),
      .cpl_failed    (cpl_failed),
      .commit_done   (commit_done)
  );

  // Answer every flow operation a few cycles after it is taken
  always @(posedge aclk) begin
    hres_valid <= 1'b0;
    if (hcmd_valid) begin
      issued <= issued + 1;
      fork
        begin
          repeat (RESULT_DELAY) @(posedge aclk);
          hres_valid <= 1'b1;
        end
      join_none
    end
  end

  task automatic write_word(logic [9:0] word, logic [31:0] data);
    @(negedge aclk);
    wr_en   = 1'b1;
    wr_word = word;
    wr_data = data;
    @(negedge aclk);
    wr_en = 1'b0;
  endtask

  task automatic expect_word(logic [9:0] word, logic [31:0] expected, string name);
    rd_word = word;
    @(negedge aclk);
    if (rd_data != expected) begin
      $error("tb_ctl_cmd: %s: read %08h, expected %08h", name, rd_data, expected);
      errors++;
    end else begin
      $display("tb_ctl_cmd: %s: %08h as expected", name, rd_data);
    end
  endtask

  // Stage an insert with the given protocol, family, ICMP type and state
  task automatic insert(logic [7:0] proto, logic family, logic [7:0] icmp_type, logic [3:0] state,
                        logic [3:0] expected, string name);
    int issued_before;
    logic [31:0] status_word;
    issued_before = issued;
    for (int word = 0; word < 8; word++) write_word(WORD_CMD_DATA + 10'(word), 32'h0a000000 + word);
    write_word(WORD_CMD_DATA + 10'd8, {icmp_type, 8'd0, 16'd77});
    write_word(WORD_CMD_DATA + 10'd9, {23'd0, family, proto});
    write_word(WORD_CMD_DATA + 10'd10, {28'd0, state});
    write_word(WORD_CMD_DATA + 10'd11, 32'd30000000);
    write_word(WORD_CMD_DATA + 10'd12, 32'd1);
    write_word(WORD_CMD_PUSH, {28'd0, `ARD_CMD_FLOW_INSERT});
    wait (cpl_valid);
    repeat (RESULT_DELAY + 2) @(negedge aclk);
    rd_word = WORD_CPL_DATA;
    @(negedge aclk);
    status_word = rd_data;
    write_word(WORD_CPL_POP, 32'd0);
    if (status_word[3:0] != expected || (expected == STATUS_BAD_CMD) != (issued == issued_before)) begin
      $error("tb_ctl_cmd: %s: status %0d, expected %0d, flow operations %0d", name,
             status_word[3:0], expected, issued - issued_before);
      errors++;
    end else begin
      $display("tb_ctl_cmd: %s: status %0d as expected", name, status_word[3:0]);
    end
  endtask

  initial begin
    leave_reset();

    // Only a write strobe stages an argument word
    write_word(WORD_CMD_DATA + 10'd3, 32'h1111_2222);
    expect_word(WORD_CMD_DATA + 10'd3, 32'h1111_2222, "written word");
    @(negedge aclk);
    wr_word = WORD_CMD_DATA + 10'd5;
    wr_data = 32'hdead_beef;
    repeat (4) @(negedge aclk);
    expect_word(WORD_CMD_DATA + 10'd5, 32'd0, "word addressed without a strobe");
    expect_word(WORD_CMD_DATA + 10'd3, 32'h1111_2222, "written word kept");

    // Echo keys of the right family are taken
    insert(PROTO_ICMPV6, 1'b1, 8'd128, `ARD_ST_ICMP_NEW, STATUS_DONE, "ICMPv6 echo on IPv6");
    insert(PROTO_ICMP, 1'b0, 8'd8, `ARD_ST_ICMP_NEW, STATUS_DONE, "ICMP echo on IPv4");

    // An ICMPv6 echo type is refused on any other protocol or family
    insert(PROTO_ICMPV6, 1'b0, 8'd128, `ARD_ST_ICMP_NEW, STATUS_BAD_CMD, "ICMPv6 on IPv4");
    insert(PROTO_ICMP, 1'b1, 8'd128, `ARD_ST_ICMP_NEW, STATUS_BAD_CMD, "ICMP on IPv6, type 128");
    insert(PROTO_ICMP, 1'b0, 8'd129, `ARD_ST_ICMP_REPLIED, STATUS_BAD_CMD,
           "ICMP on IPv4, type 129");
    insert(PROTO_ESP, 1'b0, 8'd128, `ARD_ST_ICMP_NEW, STATUS_BAD_CMD, "ESP with an echo type");

    if (errors != 0) $fatal(1, "tb_ctl_cmd FAILED with %0d errors", errors);
    $display("tb_ctl_cmd PASSED");
    $finish;
  end

endmodule
