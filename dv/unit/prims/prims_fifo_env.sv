// FIFO stimulus and scoreboard

module prims_fifo_env #(
    parameter string NAME = "fifo",
    parameter int WIDTH = 16,
    parameter int DEPTH = 8,
    parameter int FLOP_MAX_BITS = 4096
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic             aresetn;
  logic             s_valid;
  logic             s_ready;
  logic [WIDTH-1:0] s_data;
  logic             m_valid;
  logic             m_ready;
  logic [WIDTH-1:0] m_data;
  logic [ ADDR_W:0] count;

  ard_fifo #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .ADDR_W       (ADDR_W),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_dut (
      .clk    (clk),
      .aresetn(aresetn),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int lsb = 0; lsb < WIDTH; lsb += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Traffic knobs
  int push_percent = 0;
  int pop_percent = 0;
  bit first_cycle_access = 1'b0;

  // Source: hold an offered word until it is taken
  always @(posedge clk) begin
    if (first_cycle_access) begin
      s_valid <= 1'b1;
      s_data  <= random_word();
    end else if (!s_valid || s_ready || !aresetn) begin
      s_valid <= $urandom_range(99) < push_percent;
      s_data  <= random_word();
    end
  end

  // Sink
  always @(posedge clk) begin
    m_ready <= $urandom_range(99) < pop_percent;
  end

  // Scoreboard
  logic [WIDTH-1:0] expected         [$];
  bit               was_reset;
  int               waiting_cycles;
  int               pops = 0;
  int               pushes = 0;
  int               check_errors = 0;
  int               phase_errors = 0;

  assign errors = check_errors + phase_errors;

  always @(posedge clk) begin
    if (!aresetn) begin
      expected.delete();
      was_reset <= 1'b1;
      waiting_cycles <= 0;
    end else begin
      was_reset <= 1'b0;

      if (count !== (ADDR_W + 1)'(expected.size())) begin
        $error("%s: count %0d, expected %0d", NAME, count, expected.size());
        check_errors++;
      end
      if (!was_reset && s_ready !== (expected.size() < DEPTH)) begin
        $error("%s: s_ready %0b with %0d of %0d held", NAME, s_ready, expected.size(), DEPTH);
        check_errors++;
      end

      if (m_valid && m_ready) begin
        pops++;
        if (expected.size() == 0) begin
          $error("%s: pop from an empty FIFO", NAME);
          check_errors++;
        end else begin
          if (m_data !== expected[0]) begin
            $error("%s: popped %h, expected %h", NAME, m_data, expected[0]);
            check_errors++;
          end
          void'(expected.pop_front());
        end
      end
      if (s_valid && s_ready) begin
        pushes++;
        expected.push_back(s_data);
      end

      // A held word must reach the output within three cycles
      waiting_cycles <= (expected.size() != 0 && !m_valid) ? waiting_cycles + 1 : 0;
      if (waiting_cycles > 3) begin
        $error("%s: output stays empty while words are held", NAME);
        check_errors++;
      end
    end
  end

  task automatic run_phase(string label, int push_pct, int pop_pct, int cycles);
    int pops_before;
    push_percent = push_pct;
    pop_percent  = pop_pct;
    pops_before  = pops;
    repeat (cycles) @(posedge clk);
    $display("%s: %s, push %0d%%, pop %0d%%, %0d cycles, %0d popped, %0d held", NAME, label,
             push_pct, pop_pct, cycles, pops - pops_before, expected.size());
  endtask

  // Offer a word in the first cycle after reset
  task automatic reset_pulse(int cycles);
    aresetn <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    first_cycle_access <= 1'b1;
    @(posedge clk);
    aresetn <= 1'b1;
    first_cycle_access <= 1'b0;
    $display("%s: reset for %0d cycles, access in the first cycle after it", NAME, cycles);
  endtask

  initial begin
    int pops_before;

    done = 1'b0;
    aresetn = 1'b0;
    repeat (4) @(posedge clk);
    aresetn <= 1'b1;

    run_phase("balanced", 50, 50, 2000);
    run_phase("fill", 90, 20, 500);
    run_phase("full", 100, 0, 100);
    run_phase("drain", 10, 90, 500);
    run_phase("empty", 0, 100, 100);

    // Back-to-back transfers at full rate
    run_phase("warm", 100, 100, 50);
    pops_before = pops;
    run_phase("stream", 100, 100, 400);
    if (pops - pops_before < 399) begin
      $error("%s: %0d transfers in 400 cycles of full-rate traffic", NAME, pops - pops_before);
      phase_errors++;
    end

    // Reset in mid-traffic, full and empty
    run_phase("busy", 70, 60, 300);
    reset_pulse(1);
    run_phase("after", 70, 60, 300);
    run_phase("fill", 100, 0, 100);
    reset_pulse(3);
    run_phase("after", 50, 50, 300);
    run_phase("empty", 0, 100, 100);
    reset_pulse(2);

    run_phase("random", 40 + $urandom_range(40), 40 + $urandom_range(40), 2000);
    run_phase("bursty", 95, 95, 1000);
    run_phase("drain", 0, 100, 200);

    $display("%s: %0d pushes, %0d pops, %0d errors", NAME, pushes, pops, errors);
    done = 1'b1;
  end

endmodule
