// AXI4-Lite master tasks, included in tb_ovlctl
//
// Every task starts and ends just after a falling edge. Signals change only
// there and are sampled by the design at the rising edge.

// Cycles at which the last handshakes of each channel took place
int unsigned aw_take_cycle;
int unsigned b_take_cycle;
int unsigned ar_take_cycle;
int unsigned r_take_cycle;

always @(negedge clk) begin
  if (awvalid && awready) aw_take_cycle <= cycle + 1;
  if (bvalid && bready) b_take_cycle <= cycle + 1;
  if (arvalid && arready) ar_take_cycle <= cycle + 1;
  if (rvalid && rready) r_take_cycle <= cycle + 1;
end

// Cycles that the response is left waiting before bready or rready
int b_delay = 0;
int r_delay = 0;

// Print every transfer with +verbose
bit verbose = $test$plusargs("verbose");

// Count a failed check
task automatic check(input bit ok, input string what);
  if (!ok) begin
    errors++;
    $error("tb_ovlctl: %s", what);
  end
endtask

// Hold reset, then start the init sweeps of the stubbed units
task automatic apply_reset(input int cycles, input int init_delay = 50);
  @(negedge clk);
  aresetn = 1'b0;
  awvalid = 1'b0;
  wvalid = 1'b0;
  arvalid = 1'b0;
  ftab_init_done = 1'b0;
  cnt_init_done = 1'b0;
  repeat (cycles) @(negedge clk);
  aresetn = 1'b1;
  fork
    begin
      repeat (init_delay) @(negedge clk);
      ftab_init_done = 1'b1;
      repeat (30) @(negedge clk);
      cnt_init_done = 1'b1;
    end
  join_none
endtask

// Write, with AW and W together (order 0), AW first (1) or W first (2)
task automatic axil_write(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp,
                          input logic [3:0] strb = 4'hf, input int order = 0);
  bit aw_done = 1'b0;
  bit w_done = 1'b0;
  bit aw_fire;
  bit w_fire;

  awaddr = addr;
  wdata  = data;
  wstrb  = strb;
  if (order != 2) awvalid = 1'b1;
  if (order != 1) wvalid = 1'b1;
  while (!(aw_done && w_done)) begin
    aw_fire = awvalid && awready;
    w_fire  = wvalid && wready;
    @(negedge clk);
    if (aw_fire) begin
      awvalid = 1'b0;
      aw_done = 1'b1;
      if (order == 1 && !w_done) wvalid = 1'b1;
    end
    if (w_fire) begin
      wvalid = 1'b0;
      w_done = 1'b1;
      if (order == 2 && !aw_done) awvalid = 1'b1;
    end
  end
  if (b_delay > 0) begin
    bready = 1'b0;
    while (!bvalid) @(negedge clk);
    repeat (b_delay) @(negedge clk);
    bready = 1'b1;
  end
  while (!(bvalid && bready)) @(negedge clk);
  resp = bresp;
  @(negedge clk);
  if (verbose) $display("tb_ovlctl: cycle %0d write %03h = %08h resp %0d", cycle, addr, data, resp);
endtask

task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                         output logic [1:0] resp);
  araddr  = addr;
  arvalid = 1'b1;
  while (!(arvalid && arready)) @(negedge clk);
  @(negedge clk);
  arvalid = 1'b0;
  if (r_delay > 0) begin
    rready = 1'b0;
    while (!rvalid) @(negedge clk);
    repeat (r_delay) @(negedge clk);
    rready = 1'b1;
  end
  while (!(rvalid && rready)) @(negedge clk);
  data = rdata;
  resp = rresp;
  @(negedge clk);
  if (verbose) $display("tb_ovlctl: cycle %0d read %03h = %08h resp %0d", cycle, addr, data, resp);
endtask

// Checked accesses
task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
  logic [1:0] resp;
  axil_write(addr, data, resp);
  check(resp == OKAY, $sformatf("write %03h = %08h got response %0d", addr, data, resp));
endtask

task automatic write_refused(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb = 4'hf);
  logic [1:0] resp;
  axil_write(addr, data, resp, strb);
  check(resp == SLVERR, $sformatf("write %03h = %08h strb %h not refused", addr, data, strb));
endtask

task automatic read_value(input logic [11:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  axil_read(addr, data, resp);
  check(resp == OKAY, $sformatf("read %03h got response %0d", addr, resp));
endtask

task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = 32'hffff_ffff);
  logic [31:0] data;
  read_value(addr, data);
  check((data & mask) == (expected & mask), $sformatf(
        "read %03h = %08h, expected %08h (mask %08h)", addr, data, expected, mask));
endtask

task automatic read_refused(input logic [11:0] addr);
  logic [31:0] data;
  logic [ 1:0] resp;
  axil_read(addr, data, resp);
  check(resp == SLVERR && data == 32'd0, $sformatf(
        "read %03h not refused (response %0d, data %08h)", addr, resp, data));
endtask

// Wait until a STATUS bit reaches a value
task automatic wait_status(input int bit_index, input logic value, input int limit = 20000);
  logic [31:0] status;
  int polls = 0;
  do begin
    read_value(REG_STATUS, status);
    polls++;
  end while (status[bit_index] != value && polls < limit);
  check(status[bit_index] == value, $sformatf("STATUS bit %0d never became %0d", bit_index, value));
endtask
