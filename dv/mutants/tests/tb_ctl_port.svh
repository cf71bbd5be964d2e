// Control test clock and register port

  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;

  logic wr_en = 1'b0;
  logic [9:0] wr_word = '0;
  logic [31:0] wr_data = '0;
  logic wr_done;
  logic wr_error;
  logic [9:0] rd_word = '0;
  logic [31:0] rd_data;

  initial begin
    #4;
    forever #1 aclk = ~aclk;
  end

  always @(posedge aclk) cycle <= cycle + 1;

  // Stop a run that hangs
  always @(posedge aclk) begin
    if (cycle == WATCHDOG_CYCLES) $fatal(1, "%m: watchdog after %0d cycles", cycle);
  end

  // Hold reset for six cycles and give the unit four more
  task automatic leave_reset();
    repeat (6) @(negedge aclk);
    aresetn = 1'b1;
    repeat (4) @(negedge aclk);
  endtask
