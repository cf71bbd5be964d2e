// Simple dual-port RAM wrapper

module ard_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 1024,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

`ifdef ARD_RAM_MACROS
  localparam ARRAY_BITS = WIDTH * DEPTH;
  localparam FLOP_MAX_BITS = 4096;

  // Macro kinds, in order of preference on a tie
  localparam KIND_128X64 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_32X46 = 2;
  localparam KIND_COUNT = 3;

  function integer tile_width;
    input integer kind;
    begin
      if (kind == KIND_32X46) tile_width = 46;
      else tile_width = 64;
    end
  endfunction

  function integer tile_depth;
    input integer kind;
    begin
      if (kind == KIND_128X64) tile_depth = 128;
      else if (kind == KIND_64X64) tile_depth = 64;
      else tile_depth = 32;
    end
  endfunction

  function integer tile_count;
    input integer kind;
    input integer width;
    input integer depth;
    begin
      tile_count = ((width + tile_width(kind) - 1) / tile_width(kind)) *
          ((depth + tile_depth(kind) - 1) / tile_depth(kind));
    end
  endfunction

  function integer tile_bits;
    input integer kind;
    input integer width;
    input integer depth;
    begin
      tile_bits = tile_count(kind, width, depth) * tile_width(kind) * tile_depth(kind);
    end
  endfunction

  // Pick the kind with the fewest macro bits, then the fewest tiles. Kinds
  // within 1/64 of the fewest bits count as equal, because a few saved bits
  // are not worth more rows and a wider read multiplexer behind the tiles.
  function integer best_kind;
    input integer width;
    input integer depth;
    integer kind;
    integer tiles;
    integer bits;
    integer least_bits;
    integer best_tiles;
    begin
      least_bits = tile_bits(0, width, depth);
      for (kind = 1; kind < KIND_COUNT; kind = kind + 1) begin
        bits = tile_bits(kind, width, depth);
        if (bits < least_bits) begin
          least_bits = bits;
        end
      end

      best_kind  = 0;
      best_tiles = 0;
      for (kind = 0; kind < KIND_COUNT; kind = kind + 1) begin
        tiles = tile_count(kind, width, depth);
        bits  = tile_bits(kind, width, depth);
        if ((bits - least_bits) * 64 <= least_bits && (best_tiles == 0 || tiles < best_tiles)) begin
          best_kind  = kind;
          best_tiles = tiles;
        end
      end
    end
  endfunction

  localparam USE_MACRO = ARRAY_BITS > FLOP_MAX_BITS;
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (!USE_MACRO) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Read before write on a shared address
      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

`ifdef ARD_RAM_MACROS
  generate
    if (USE_MACRO) begin : g_macros
      localparam KIND = best_kind(WIDTH, DEPTH);
      localparam TILE_W = tile_width(KIND);
      localparam TILE_D = tile_depth(KIND);
      localparam TILE_AW = $clog2(TILE_D);
      localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
      localparam ROW_SLOTS = 1 << ROW_W;
      localparam [31:0] LINE_W = COLS * TILE_W;
      localparam FULL_AW = TILE_AW + ROW_W;

      wire [         FULL_AW-1:0] rd_addr_full;
      wire [         FULL_AW-1:0] wr_addr_full;
      wire [          LINE_W-1:0] wr_data_line;
      wire [ROW_SLOTS*LINE_W-1:0] rd_data_rows;
      wire [           ROW_W-1:0] rd_row;
      wire [           ROW_W-1:0] wr_row;
      reg  [           ROW_W-1:0] read_row_reg;

      // Widen addresses and data to the tile grid
      if (FULL_AW > ADDR_W) begin : g_addr_pad
        assign rd_addr_full = {{(FULL_AW - ADDR_W) {1'b0}}, rd_addr};
        assign wr_addr_full = {{(FULL_AW - ADDR_W) {1'b0}}, wr_addr};
      end else begin : g_addr_cut
        assign rd_addr_full = rd_addr[FULL_AW-1:0];
        assign wr_addr_full = wr_addr[FULL_AW-1:0];
      end

      if (LINE_W > WIDTH) begin : g_data_pad
        assign wr_data_line = {{(LINE_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_data_full
        assign wr_data_line = wr_data;
      end

      // Tie off the rows past the last tile
      if (ROW_SLOTS > ROWS) begin : g_row_fill
        assign rd_data_rows[ROW_SLOTS*LINE_W-1:ROWS*LINE_W] = {((ROW_SLOTS - ROWS) * LINE_W) {1'b0}};
      end

      assign rd_row = rd_addr_full[FULL_AW-1:TILE_AW];
      assign wr_row = wr_addr_full[FULL_AW-1:TILE_AW];

      // Steer the read mux from the row that was read
      always @(posedge clk) begin
        if (rd_en) begin
          read_row_reg <= rd_row;
        end
      end

      assign rd_data = rd_data_rows[read_row_reg*LINE_W+:WIDTH];

      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_VALUE = row_index;
        wire tile_rd_en;
        wire tile_wr_en;

        assign tile_rd_en = rd_en && rd_row == ROW_VALUE;
        assign tile_wr_en = wr_en && wr_row == ROW_VALUE;

        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          localparam DATA_LSB = col_index * TILE_W;
          localparam READ_LSB = row_index * LINE_W + DATA_LSB;

          if (KIND == KIND_128X64) begin : g_128x64
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr_full[TILE_AW-1:0]),
                .rdata_out(rd_data_rows[READ_LSB+:TILE_W]),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr_full[TILE_AW-1:0]),
                .wdata_in (wr_data_line[DATA_LSB+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}})
            );
          end else if (KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr_full[TILE_AW-1:0]),
                .rdata_out(rd_data_rows[READ_LSB+:TILE_W]),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr_full[TILE_AW-1:0]),
                .wdata_in (wr_data_line[DATA_LSB+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (rd_addr_full[TILE_AW-1:0]),
                .rdata_out(rd_data_rows[READ_LSB+:TILE_W]),
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (wr_addr_full[TILE_AW-1:0]),
                .wdata_in (wr_data_line[DATA_LSB+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}})
            );
          end
        end
      end
    end
  endgenerate
`endif

endmodule
