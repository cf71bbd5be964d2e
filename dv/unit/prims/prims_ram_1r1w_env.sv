// Simple dual-port RAM stimulus and scoreboard

module prims_ram_1r1w_env #(
    parameter string NAME = "ram_1r1w",
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [ WIDTH-1:0] wr_data = '0;

  ard_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int lsb = 0; lsb < WIDTH; lsb += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Reference contents, read before write
  logic [WIDTH-1:0] model               [DEPTH];
  bit               written             [DEPTH];
  bit               read_pending = 1'b0;
  logic [WIDTH-1:0] read_expected;
  int               reads_checked = 0;
  int               collisions = 0;
  int               check_errors = 0;

  assign errors = check_errors;

  always @(posedge clk) begin
    if (read_pending && rd_data !== read_expected) begin
      $error("%s: read %h, expected %h", NAME, rd_data, read_expected);
      check_errors++;
    end
    if (read_pending) begin
      reads_checked++;
    end

    read_pending <= 1'b0;
    if (rd_en && written[rd_addr]) begin
      read_pending  <= 1'b1;
      read_expected <= model[rd_addr];
      if (wr_en && wr_addr == rd_addr) begin
        collisions++;
      end
    end
    if (wr_en) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
    end
  end

  task automatic cycle(bit read, int read_index, bit write, int write_index);
    rd_en   <= read;
    rd_addr <= ADDR_W'(read_index);
    wr_en   <= write;
    wr_addr <= ADDR_W'(write_index);
    wr_data <= random_word();
    @(posedge clk);
  endtask

  initial begin
    done = 1'b0;
    @(posedge clk);

    // Sweep every word, then read it back while rewriting it
    for (int index = 0; index < DEPTH; index++) cycle(1'b0, 0, 1'b1, index);
    for (int index = 0; index < DEPTH; index++) cycle(1'b1, index, 1'b1, index);
    for (int index = 0; index < DEPTH; index++) cycle(1'b1, index, 1'b0, 0);
    $display("%s: sweep of %0d words, %0d reads checked", NAME, DEPTH, reads_checked);

    // Write then read on the next cycle
    for (int step = 0; step < 200; step++) begin
      automatic int index = $urandom_range(DEPTH - 1);
      cycle(1'b0, 0, 1'b1, index);
      cycle(1'b1, index, 1'b1, $urandom_range(DEPTH - 1));
    end

    // Random traffic, a quarter of it on one address
    for (int step = 0; step < 4000; step++) begin
      automatic int read_index = $urandom_range(DEPTH - 1);
      automatic int write_index = $urandom_range(3) == 0 ? read_index : $urandom_range(DEPTH - 1);
      cycle(1'($urandom_range(1)), read_index, 1'($urandom_range(1)), write_index);
    end
    repeat (2) cycle(1'b0, 0, 1'b0, 0);

    $display("%s: %0d reads checked, %0d on a written address, %0d errors", NAME, reads_checked,
             collisions, errors);
    done = 1'b1;
  end

endmodule
