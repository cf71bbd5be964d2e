// Single-port RAM stimulus and scoreboard

module prims_ram_1rw_env #(
    parameter string NAME = "ram_1rw",
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              en = 1'b0;
  logic              we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [ WIDTH-1:0] wdata = '0;
  logic [ WIDTH-1:0] rdata;

  ard_ram_1rw #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int lsb = 0; lsb < WIDTH; lsb += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Reference contents
  logic [WIDTH-1:0] model               [DEPTH];
  bit               written             [DEPTH];
  bit               read_pending = 1'b0;
  logic [WIDTH-1:0] read_expected;
  int               reads_checked = 0;
  int               check_errors = 0;

  assign errors = check_errors;

  always @(posedge clk) begin
    if (read_pending && rdata !== read_expected) begin
      $error("%s: read %h, expected %h", NAME, rdata, read_expected);
      check_errors++;
    end
    if (read_pending) begin
      reads_checked++;
    end

    read_pending <= 1'b0;
    if (en && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end
    if (en && !we && written[addr]) begin
      read_pending  <= 1'b1;
      read_expected <= model[addr];
    end
  end

  task automatic access (bit write, int index);
    en    <= 1'b1;
    we    <= write;
    addr  <= ADDR_W'(index);
    wdata <= random_word();
    @(posedge clk);
  endtask

  task automatic idle();
    en <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    done = 1'b0;
    @(posedge clk);

    // Sweep every word, then read it back
    for (int index = 0; index < DEPTH; index++) access (1'b1, index);
    for (int index = 0; index < DEPTH; index++) access (1'b0, index);
    $display("%s: sweep of %0d words, %0d reads checked", NAME, DEPTH, reads_checked);

    // Read right after write, same and other address
    for (int step = 0; step < 200; step++) begin
      automatic int index = $urandom_range(DEPTH - 1);
      access (1'b1, index);
      access (1'b0, index);
      access (1'b0, $urandom_range(DEPTH - 1));
    end

    // Random mix with idle cycles
    for (int step = 0; step < 4000; step++) begin
      if ($urandom_range(3) == 0) begin
        idle();
      end else begin
        access (1'($urandom_range(1)), $urandom_range(DEPTH - 1));
      end
    end
    repeat (2) idle();

    $display("%s: %0d reads checked, %0d errors", NAME, reads_checked, errors);
    done = 1'b1;
  end

endmodule
