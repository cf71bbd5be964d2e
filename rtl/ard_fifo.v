// Synchronous first-word fall-through FIFO

module ard_fifo #(
    parameter WIDTH         = 32,
    parameter DEPTH         = 8,
    parameter ADDR_W        = $clog2(DEPTH),
    parameter FLOP_MAX_BITS = 4096
) (
    input  wire             clk,
    input  wire             aresetn,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [ ADDR_W:0] count
);

  localparam [ADDR_W:0] FULL_COUNT = {1'b1, {ADDR_W{1'b0}}};
  localparam USE_RAM = WIDTH * DEPTH > FLOP_MAX_BITS;

  wire              push;
  wire              pop;

  reg  [ADDR_W-1:0] wr_ptr_reg;
  reg  [ADDR_W-1:0] rd_ptr_reg;
  reg  [  ADDR_W:0] count_reg;
  reg               s_ready_reg;
  wire [  ADDR_W:0] count_next;

  assign push = s_valid && s_ready_reg;
  assign pop = m_valid && m_ready;

  assign count_next = count_reg + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};

  // Track occupancy and input side
  always @(posedge clk) begin
    if (!aresetn) begin
      wr_ptr_reg  <= {ADDR_W{1'b0}};
      count_reg   <= {(ADDR_W + 1) {1'b0}};
      s_ready_reg <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      count_reg   <= count_next;
      s_ready_reg <= count_next != FULL_COUNT;
    end
  end

  assign s_ready = s_ready_reg;
  assign count   = count_reg;

  generate
    if (!USE_RAM) begin : g_flops
      reg [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg             m_valid_reg;

      always @(posedge clk) begin
        if (push) begin
          mem_reg[wr_ptr_reg] <= s_data;
        end
      end

      // Advance the read side
      always @(posedge clk) begin
        if (!aresetn) begin
          rd_ptr_reg  <= {ADDR_W{1'b0}};
          m_valid_reg <= 1'b0;
        end else begin
          if (pop) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
          m_valid_reg <= count_next != {(ADDR_W + 1) {1'b0}};
        end
      end

      assign m_valid = m_valid_reg;
      assign m_data  = mem_reg[rd_ptr_reg];
    end else begin : g_ram
      // The output entry is either out_data_reg or the word arriving from the
      // RAM, never both. A fetch is issued only when that entry is free or
      // leaving, so the arriving word always has a place to go.
      reg  [ ADDR_W:0] stored_reg;
      reg              arriving_reg;
      reg              out_valid_reg;
      reg  [WIDTH-1:0] out_data_reg;
      wire [WIDTH-1:0] rd_data;
      wire             fetch;

      assign fetch = stored_reg != {(ADDR_W + 1) {1'b0}} && (!m_valid || m_ready);

      ard_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (fetch),
          .rd_addr(rd_ptr_reg),
          .rd_data(rd_data),
          .wr_en  (push),
          .wr_addr(wr_ptr_reg),
          .wr_data(s_data)
      );

      // Move words from the RAM to the output entry
      always @(posedge clk) begin
        if (!aresetn) begin
          rd_ptr_reg    <= {ADDR_W{1'b0}};
          stored_reg    <= {(ADDR_W + 1) {1'b0}};
          arriving_reg  <= 1'b0;
          out_valid_reg <= 1'b0;
        end else begin
          if (fetch) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
          stored_reg    <= stored_reg + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, fetch};
          arriving_reg  <= fetch;
          out_valid_reg <= m_valid && !m_ready;
        end
      end

      // Park an arriving word that is not taken
      always @(posedge clk) begin
        if (arriving_reg && !m_ready) begin
          out_data_reg <= rd_data;
        end
      end

      assign m_valid = out_valid_reg || arriving_reg;
      assign m_data  = out_valid_reg ? out_data_reg : rd_data;
    end
  endgenerate

endmodule
