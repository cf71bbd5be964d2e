// Flow table bucket RAMs and write-back stage

`include "ard_defs.vh"

module ard_ftab_store #(
    parameter BUCKETS = `ARD_FT_BUCKETS,
    parameter WAYS    = `ARD_FT_WAYS,
    parameter TABLES  = 4
) (
    input  wire                        aclk,
    input  wire                        aresetn,
    // Read of the operation entering stage f1. A table of fewer buckets reads only the low
    // bits of each index.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 4*`ARD_FT_BKT_W-1:0] rd_index,
    // verilator lint_on UNUSEDSIGNAL
    output wire [4*WAYS*`ARD_FE_W-1:0] ram_rd_data,
    output wire                        init_done,

    // Write of the update stage, with the stamps a scan leaves
    input wire [4*`ARD_FT_BKT_W-1:0] index_u,
    input wire [4*WAYS*`ARD_FE_W-1:0] upd_base,
    input wire [4*WAYS-1:0] upd_scan_live,
    input wire upd_new_key,
    input wire [`ARD_FE_W-1:0] upd_entry,
    input wire [1:0] upd_wr_end,
    input wire [1:0] upd_wr_maxend,
    input wire [1:0] upd_wr_maxwin,
    input wire [1:0] upd_wr_scale,
    input wire [1:0] upd_wr_finend,
    input wire [1:0] upd_live_at,
    input wire [`ARD_FT_BEHIND-1:0] upd_flushed,
    input wire upd_seen_fresh,
    input wire upd_tmo_set,
    input wire [`ARD_ST_W-1:0] upd_tmo_state,
    input wire upd_tmo_ge1,
    input wire upd_tmo_ge2,
    input wire [3:0] upd_wen,
    input wire [4*WAYS-1:0] upd_way,
    input wire upd_scan,
    input wire upd_updated,
    input wire upd_created,
    input wire upd_host,
    input wire upd_keep,
    input wire upd_estab,
    input wire upd_sent,
    input wire scan_fmark,
    input wire [`ARD_GEN_W-1:0] scan_gen,

    // Write-back registers, the same one cycle older and the valid bits the loop reads
    output reg [3:0] wb_wen,
    output reg [4*`ARD_FT_BKT_W-1:0] wb_index,
    output wire [4*WAYS*`ARD_FE_W-1:0] wb_image,
    output reg [4*WAYS-1:0] wb_way,
    output reg wb_scan,
    output reg wb_new_key,
    output reg [`ARD_FE_W-1:0] wb_entry,
    output reg wb_updated,
    output reg wb_created,
    output reg wb_host,
    output reg [1:0] wb_wr_end,
    output reg [1:0] wb_wr_maxend,
    output reg [1:0] wb_wr_maxwin,
    output reg [1:0] wb_wr_scale,
    output reg [1:0] wb_wr_finend,
    output reg [1:0] wb_live_at,
    output reg [`ARD_FT_BEHIND-1:0] wb_flushed,
    output reg wb_seen_fresh,
    output reg wb_tmo_set,
    output reg [`ARD_ST_W-1:0] wb_tmo_state,
    output reg wb_tmo_ge1,
    output reg wb_tmo_ge2,
    output reg wb_keep,
    output reg wb_estab,
    output reg wb_sent,
    output reg [3:0] wb2_wen,
    output reg [4*WAYS*`ARD_FE_W-1:0] wb2_image,
    output wire [4*WAYS-1:0] wb_loop_valid
);

  localparam FE_W = `ARD_FE_W;
  localparam BK_W = WAYS * FE_W;
  localparam IMG_W = 4 * BK_W;
  localparam SLOTS = 4 * WAYS;
  localparam BKT_W = `ARD_FT_BKT_W;
  localparam IDX_W = BUCKETS > 1 ? $clog2(BUCKETS) : 1;
  localparam integer LAST_BUCKET = BUCKETS - 1;
  localparam [IDX_W-1:0] INDEX_LAST = LAST_BUCKET[IDX_W-1:0];
  localparam [3:0] TABLE_MASK = TABLES >= 4 ? 4'b1111 : TABLES >= 2 ? 4'b0011 : 4'b0001;

  // Init sweep
  reg             init_busy_reg;
  reg             init_done_reg;
  reg [IDX_W-1:0] init_index_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      init_busy_reg  <= 1'b1;
      init_done_reg  <= 1'b0;
      init_index_reg <= {IDX_W{1'b0}};
    end else if (init_busy_reg) begin
      init_index_reg <= init_index_reg + {{(IDX_W - 1) {1'b0}}, 1'b1};
      if (init_index_reg == INDEX_LAST) begin
        init_busy_reg <= 1'b0;
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // Write-back registers that only the merge reads
  reg [     IMG_W-1:0] wb_base;
  reg [     SLOTS-1:0] wb_scan_live;
  reg                  wb_scan_fmark;
  reg [`ARD_GEN_W-1:0] wb_scan_gen;

  // Give the merge its own register of the written entry, and the written way as the ways
  // whose valid bit the write sets or clears, because their fan-out over every way of the
  // image would otherwise slow the registers that the update loop reads. The valid bits that
  // the loop and the flag fixes read are merged from the same two registers, so that the
  // select of the wide image lies on neither. A plain copy of the way would not do, because
  // synthesis merges registers that take the same input.
  reg [      FE_W-1:0] merge_entry_reg;
  reg [     SLOTS-1:0] valid_set_reg;
  reg [     SLOTS-1:0] valid_clear_reg;

  ard_ftab_merge #(
      .WAYS(WAYS)
  ) u_merge (
      .base       (wb_base),
      .way        (valid_set_reg | valid_clear_reg),
      .entry      (merge_entry_reg),
      .valid_set  (valid_set_reg),
      .valid_clear(valid_clear_reg),
      .scan       (wb_scan),
      .scan_live  (wb_scan_live),
      .scan_fmark (wb_scan_fmark),
      .scan_gen   (wb_scan_gen),
      .image      (wb_image),
      .valid      (wb_loop_valid)
  );

  // Bucket RAMs, one per table, swept empty after reset
  wire [        3:0] ram_wr_en;
  wire [4*IDX_W-1:0] ram_wr_addr;
  wire [  IMG_W-1:0] ram_wr_data;

  genvar table_gen;
  generate
    for (table_gen = 0; table_gen < TABLES; table_gen = table_gen + 1) begin : g_table
      assign ram_wr_en[table_gen] = init_busy_reg || wb_wen[table_gen];
      assign ram_wr_addr[table_gen*IDX_W+:IDX_W] = init_busy_reg ? init_index_reg :
          wb_index[table_gen*BKT_W+:IDX_W];
      assign ram_wr_data[table_gen*BK_W+:BK_W] = init_busy_reg ? {BK_W{1'b0}} :
          wb_image[table_gen*BK_W+:BK_W];

      ard_ram_1r1w #(
          .WIDTH (BK_W),
          .DEPTH (BUCKETS),
          .ADDR_W(IDX_W)
      ) u_ram (
          .clk    (aclk),
          .rd_en  (1'b1),
          .rd_addr(rd_index[table_gen*BKT_W+:IDX_W]),
          .rd_data(ram_rd_data[table_gen*BK_W+:BK_W]),
          .wr_en  (ram_wr_en[table_gen]),
          .wr_addr(ram_wr_addr[table_gen*IDX_W+:IDX_W]),
          .wr_data(ram_wr_data[table_gen*BK_W+:BK_W])
      );
    end

    // Tie off the tables that a small configuration leaves out, so they read as empty
    for (table_gen = TABLES; table_gen < 4; table_gen = table_gen + 1) begin : g_absent
      assign ram_wr_en[table_gen] = 1'b0;
      assign ram_wr_addr[table_gen*IDX_W+:IDX_W] = {IDX_W{1'b0}};
      assign ram_wr_data[table_gen*BK_W+:BK_W] = {BK_W{1'b0}};
      assign ram_rd_data[table_gen*BK_W+:BK_W] = {BK_W{1'b0}};
    end
  endgenerate

  // Write-back registers
  always @(posedge aclk) begin
    wb_index        <= index_u;
    wb_base         <= upd_base;
    wb_scan_live    <= upd_scan_live;
    wb_scan_fmark   <= scan_fmark;
    wb_scan_gen     <= scan_gen;
    wb_new_key      <= upd_new_key;
    wb_entry        <= upd_entry;
    merge_entry_reg <= upd_entry;
    wb_wr_end       <= upd_wr_end;
    wb_wr_maxend    <= upd_wr_maxend;
    wb_wr_maxwin    <= upd_wr_maxwin;
    wb_wr_scale     <= upd_wr_scale;
    wb_wr_finend    <= upd_wr_finend;
    wb_live_at      <= upd_live_at;
    wb_flushed      <= upd_flushed;
    wb_seen_fresh   <= upd_seen_fresh;
    wb_tmo_set      <= upd_tmo_set;
    wb_tmo_state    <= upd_tmo_state;
    wb_tmo_ge1      <= upd_tmo_ge1;
    wb_tmo_ge2      <= upd_tmo_ge2;
    wb2_image       <= wb_image;
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      wb_wen     <= 4'd0;
      wb_way     <= {SLOTS{1'b0}};
      wb_scan    <= 1'b0;
      wb_updated <= 1'b0;
      wb_created <= 1'b0;
      wb_host    <= 1'b0;
      wb_keep    <= 1'b0;
      wb_estab   <= 1'b0;
      wb_sent    <= 1'b0;
      wb2_wen    <= 4'd0;
    end else begin
      wb_wen     <= upd_wen & TABLE_MASK;
      wb_way     <= upd_way;
      wb_scan    <= upd_scan;
      wb_updated <= upd_updated;
      wb_created <= upd_created;
      wb_host    <= upd_host;
      wb_keep    <= upd_keep;
      wb_estab   <= upd_estab;
      wb_sent    <= upd_sent;
      wb2_wen    <= wb_wen;
    end
  end

  // Ways whose valid bit the write sets or clears
  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_set_reg   <= {SLOTS{1'b0}};
      valid_clear_reg <= {SLOTS{1'b0}};
    end else begin
      valid_set_reg   <= upd_way & {SLOTS{upd_entry[`ARD_FE_VALID_LSB]}};
      valid_clear_reg <= upd_way & {SLOTS{!upd_entry[`ARD_FE_VALID_LSB]}};
    end
  end

endmodule
