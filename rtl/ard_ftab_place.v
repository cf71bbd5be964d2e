// Placement of a new flow entry

`include "ard_defs.vh"

module ard_ftab_place #(
    parameter WAYS   = `ARD_FT_WAYS,
    parameter TABLES = 4,
    parameter CNT_W  = 4
) (
    // Live counts before the write ahead, and the same plus and minus one
    input wire [4*CNT_W-1:0] count,
    input wire [4*CNT_W-1:0] count_up,
    input wire [4*CNT_W-1:0] count_down,

    // The write ahead and the live ways around it
    input wire [       3:0] same_bucket,
    input wire [4*WAYS-1:0] wr_way,
    input wire [4*WAYS-1:0] live_before,
    input wire [4*WAYS-1:0] live_after,

    output reg [4*WAYS-1:0] place,
    output reg              full
);

  localparam integer WAYS_ALL = WAYS;
  localparam [CNT_W-1:0] COUNT_FULL = WAYS_ALL[CNT_W-1:0];

  reg [CNT_W-1:0] table_count[0:3];
  reg [WAYS-1:0] free_way[0:3];
  reg [CNT_W-1:0] low_count;
  reg [CNT_W-1:0] high_count;
  reg [1:0] low_table;
  reg [1:0] high_table;
  reg [1:0] best_table;
  reg was_live;
  reg is_live;
  reg found;

  integer table_index;
  integer way;

  // Adjust each count by the one way the write ahead changed. Tables left out of a small
  // configuration count as full, so they never take an entry.
  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      was_live = |(live_before[table_index*WAYS+:WAYS] & wr_way[table_index*WAYS+:WAYS]);
      is_live  = |(live_after[table_index*WAYS+:WAYS] & wr_way[table_index*WAYS+:WAYS]);
      if (table_index >= TABLES) begin
        table_count[table_index] = COUNT_FULL;
      end else if (same_bucket[table_index] && is_live && !was_live) begin
        table_count[table_index] = count_up[table_index*CNT_W+:CNT_W];
      end else if (same_bucket[table_index] && was_live && !is_live) begin
        table_count[table_index] = count_down[table_index*CNT_W+:CNT_W];
      end else begin
        table_count[table_index] = count[table_index*CNT_W+:CNT_W];
      end
    end
  end

  // Lowest free way of each table
  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      free_way[table_index] = {WAYS{1'b0}};
      found = 1'b0;
      for (way = 0; way < WAYS; way = way + 1) begin
        if (!found && table_index < TABLES && !live_after[table_index*WAYS+way]) begin
          free_way[table_index][way] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  // Fewest live entries, lowest table on a tie
  always @* begin
    low_table = table_count[1] < table_count[0] ? 2'd1 : 2'd0;
    low_count = table_count[1] < table_count[0] ? table_count[1] : table_count[0];
    high_table = table_count[3] < table_count[2] ? 2'd3 : 2'd2;
    high_count = table_count[3] < table_count[2] ? table_count[3] : table_count[2];
    best_table = high_count < low_count ? high_table : low_table;
    full = table_count[0] == COUNT_FULL && table_count[1] == COUNT_FULL &&
        table_count[2] == COUNT_FULL && table_count[3] == COUNT_FULL;
    place = {(4 * WAYS) {1'b0}};
    place[best_table*WAYS+:WAYS] = free_way[best_table];
  end

endmodule
