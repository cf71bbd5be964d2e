// Single-port RAM wrapper

module ard_ram_1rw #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 1024,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef ARD_RAM_MACROS
  localparam ARRAY_BITS = WIDTH * DEPTH;
  localparam FLOP_MAX_BITS = 4096;

  // Macro kinds, in order of preference on a tie
  localparam KIND_2048X39 = 0;
  localparam KIND_256X256 = 1;
  localparam KIND_64X256 = 2;
  localparam KIND_COUNT = 3;

  function integer tile_width;
    input integer kind;
    begin
      if (kind == KIND_2048X39) tile_width = 39;
      else tile_width = 256;
    end
  endfunction

  function integer tile_depth;
    input integer kind;
    begin
      if (kind == KIND_64X256) tile_depth = 64;
      else if (kind == KIND_256X256) tile_depth = 256;
      else tile_depth = 2048;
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
      reg [WIDTH-1:0] rdata_reg;

      // Update rdata on reads only
      always @(posedge clk) begin
        if (en && we) begin
          mem_reg[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end

      assign rdata = rdata_reg;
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

      wire [FULL_AW-1:0] addr_full;
      wire [LINE_W-1:0] wdata_line;
      wire [ROW_SLOTS*LINE_W-1:0] rdata_rows;
      wire [ROW_W-1:0] row;
      reg [ROW_W-1:0] read_row_reg;

      // Widen address and data to the tile grid
      if (FULL_AW > ADDR_W) begin : g_addr_pad
        assign addr_full = {{(FULL_AW - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_cut
        assign addr_full = addr[FULL_AW-1:0];
      end

      if (LINE_W > WIDTH) begin : g_data_pad
        assign wdata_line = {{(LINE_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_data_full
        assign wdata_line = wdata;
      end

      // Tie off the rows past the last tile
      if (ROW_SLOTS > ROWS) begin : g_row_fill
        assign rdata_rows[ROW_SLOTS*LINE_W-1:ROWS*LINE_W] = {((ROW_SLOTS - ROWS) * LINE_W) {1'b0}};
      end

      assign row = addr_full[FULL_AW-1:TILE_AW];

      // Steer the read mux from the row that was read
      always @(posedge clk) begin
        if (en && !we) begin
          read_row_reg <= row;
        end
      end

      assign rdata = rdata_rows[read_row_reg*LINE_W+:WIDTH];

      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_VALUE = row_index;
        wire tile_en;

        assign tile_en = en && row == ROW_VALUE;

        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          localparam DATA_LSB = col_index * TILE_W;
          localparam READ_LSB = row_index * LINE_W + DATA_LSB;

          if (KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_tile (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(addr_full[TILE_AW-1:0]),
                .wd_in  (wdata_line[DATA_LSB+:TILE_W]),
                .rd_out (rdata_rows[READ_LSB+:TILE_W])
            );
          end else if (KIND == KIND_256X256) begin : g_256x256
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(addr_full[TILE_AW-1:0]),
                .wd_in  (wdata_line[DATA_LSB+:TILE_W]),
                .rd_out (rdata_rows[READ_LSB+:TILE_W])
            );
          end else begin : g_64x256
            fakeram7_64x256 u_tile (
                .clk    (clk),
                .ce_in  (tile_en),
                .we_in  (we),
                .addr_in(addr_full[TILE_AW-1:0]),
                .wd_in  (wdata_line[DATA_LSB+:TILE_W]),
                .rd_out (rdata_rows[READ_LSB+:TILE_W])
            );
          end
        end
      end
    end
  endgenerate
`endif

endmodule
