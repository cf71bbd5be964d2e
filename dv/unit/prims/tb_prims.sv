// Primitive testbench

module tb_prims;

  localparam int ENV_COUNT = 9;
  localparam int TIMEOUT_CYCLES = 200000;

  logic clk = 1'b0;
  logic [ENV_COUNT-1:0] done;
  int errors[ENV_COUNT];

  always #1 clk = ~clk;

  // FIFOs in flops and in RAM
  prims_fifo_env #(
      .NAME ("fifo_flop_16x8"),
      .WIDTH(16),
      .DEPTH(8)
  ) u_fifo_flop (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  prims_fifo_env #(
      .NAME ("fifo_flop_1x2"),
      .WIDTH(1),
      .DEPTH(2)
  ) u_fifo_tiny (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  prims_fifo_env #(
      .NAME         ("fifo_ram_16x16"),
      .WIDTH        (16),
      .DEPTH        (16),
      .FLOP_MAX_BITS(0)
  ) u_fifo_ram (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  prims_fifo_env #(
      .NAME ("fifo_ram_72x64"),
      .WIDTH(72),
      .DEPTH(64)
  ) u_fifo_wide (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Single-port RAMs, each shape picks another macro
  prims_ram_1rw_env #(
      .NAME ("ram_1rw_80x4096"),
      .WIDTH(80),
      .DEPTH(4096)
  ) u_ram_1rw_deep (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  prims_ram_1rw_env #(
      .NAME ("ram_1rw_300x200"),
      .WIDTH(300),
      .DEPTH(200)
  ) u_ram_1rw_wide (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  prims_ram_1rw_env #(
      .NAME ("ram_1rw_256x150"),
      .WIDTH(256),
      .DEPTH(150)
  ) u_ram_1rw_rows (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  // Simple dual-port RAMs
  prims_ram_1r1w_env #(
      .NAME ("ram_1r1w_70x200"),
      .WIDTH(70),
      .DEPTH(200)
  ) u_ram_1r1w_odd (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  prims_ram_1r1w_env #(
      .NAME ("ram_1r1w_64x256"),
      .WIDTH(64),
      .DEPTH(256)
  ) u_ram_1r1w_even (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  // Wait for every environment, then report
  initial begin
    int seed;
    int total;
    int cycles;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_prims: seed %0d", seed);

    cycles = 0;
    while (done !== '1 && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
    end

    total = 0;
    foreach (errors[index]) total += errors[index];
    if (done !== '1) begin
      $fatal(1, "tb_prims: timeout after %0d cycles, done %b", cycles, done);
    end else if (total != 0) begin
      $fatal(1, "tb_prims: %0d errors", total);
    end
    $display("tb_prims: %0d environments, %0d cycles, no errors", ENV_COUNT, cycles);
    $finish;
  end

endmodule
