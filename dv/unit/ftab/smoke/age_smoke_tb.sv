// Time base and sweep tracking smoke test

`include "ard_defs.vh"

module age_smoke_tb;

  localparam int BUCKETS = 8;
  localparam int DRAIN = `ARD_SLOT_TO_VERDICT;

  logic clk;
  logic aresetn = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  logic                     op_valid = 1'b0;
  logic [   `ARD_OPB_W-1:0] op_data = '0;
  logic                     scan_take = 1'b0;
  logic                     reval_start = 1'b0;
  logic [             31:0] now_us;
  logic                     fmark;
  logic [  `ARD_RULE_W-1:0] flush_rule;
  logic [`ARD_FT_BKT_W-1:0] scan_index;
  logic                     flush_done;
  logic                     reval_busy;

  ard_age #(
      .BUCKETS(BUCKETS)
  ) u_age (
      .aclk       (clk),
      .aresetn    (aresetn),
      .op_valid   (op_valid),
      .op_data    (op_data),
      .scan_take  (scan_take),
      .reval_start(reval_start),
      .now_us     (now_us),
      .fmark      (fmark),
      .flush_rule (flush_rule),
      .scan_index (scan_index),
      .flush_done (flush_done),
      .reval_busy (reval_busy)
  );

  int unsigned cyc;
  int errors = 0;
  int unsigned done_at[$];

  always @(posedge clk) begin
    if (!aresetn) cyc <= 0;
    else cyc <= cyc + 1;
  end

  always @(negedge clk) begin
    if (aresetn && flush_done) done_at.push_back(cyc);
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $error("age: %s", what);
      errors++;
    end
  endtask

  // One maintenance operation in the next cycle
  task automatic maint(input logic [`ARD_OP_W-1:0] kind, input logic [`ARD_FT_BKT_W-1:0] index = 0,
                       input bit mark = 0, input logic [`ARD_RULE_W-1:0] rule = 0);
    @(negedge clk);
    op_valid = 1'b1;
    op_data = '0;
    `ARD_OPB_KIND(op_data) = kind;
    `ARD_OPB_SCAN(op_data) = index;
    `ARD_OPB_FMARK(op_data) = mark;
    `ARD_OPB_FRULE(op_data) = rule;
    scan_take = kind == `ARD_OP_SCAN;
    @(negedge clk);
    op_valid  = 1'b0;
    scan_take = 1'b0;
  endtask

  task automatic sweep_from(input int unsigned first);
    for (int unsigned i = first; i < BUCKETS; i++) maint(`ARD_OP_SCAN, `ARD_FT_BKT_W'(i));
  endtask

  initial begin
    int unsigned last_scan;
    $display("age: reset");
    repeat (3) @(negedge clk);
    check(
        now_us == 0 && scan_index == 0 && fmark == 0 && flush_rule == `ARD_RULE_NONE &&
          !flush_done && !reval_busy,
        "reset values");
    aresetn = 1'b1;

    $display("age: microsecond tick");
    while (cyc < 449) @(negedge clk);
    check(now_us == 0, "time before the first tick");
    @(negedge clk);
    check(now_us == 1, "time after the first tick");

    $display("age: flush waits for a sweep that starts after it");
    sweep_from(0);
    sweep_from(0);
    maint(`ARD_OP_SCAN, 0);
    maint(`ARD_OP_SCAN, 1);
    maint(`ARD_OP_FLUSH, 0, 1'b1, 13'd17);
    check(fmark == 1'b1 && flush_rule == 13'd17, "flush stamps loaded");
    sweep_from(2);
    check(done_at.size() == 0, "no flush done after a partial sweep");
    sweep_from(0);
    last_scan = cyc - 1;
    repeat (DRAIN + 4) @(negedge clk);
    check(done_at.size() == 1 && done_at[0] == last_scan + DRAIN, $sformatf(
          "flush done once, %0d cycles after the last scan", DRAIN));
    check(scan_index == 0, "scanner index wrapped");

    $display("age: revalidation sweep");
    @(negedge clk);
    reval_start = 1'b1;
    @(negedge clk);
    reval_start = 1'b0;
    check(reval_busy, "busy after the start");
    sweep_from(0);
    check(reval_busy, "busy until written back");
    repeat (DRAIN + 2) @(negedge clk);
    check(!reval_busy, "idle after the sweep was written back");

    $display("age: reset in the middle of a flush");
    maint(`ARD_OP_FLUSH, 0, 1'b0, 13'd5);
    sweep_from(0);
    aresetn = 1'b0;
    @(negedge clk);
    aresetn = 1'b1;
    done_at.delete();
    repeat (DRAIN + 4) @(negedge clk);
    check(done_at.size() == 0 && flush_rule == `ARD_RULE_NONE, "reset drops the flush");

    if (errors == 0) begin
      $display("age: PASS");
      $display("1 passed, 0 failed");
    end else begin
      $display("age: FAIL with %0d errors", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
