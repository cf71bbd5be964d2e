// Time base, scanner index, flush and revalidation tracking

`include "ard_defs.vh"

module ard_age #(
    parameter BUCKETS = `ARD_FT_BUCKETS
) (
    input wire aclk,
    input wire aresetn,

    input wire                  op_valid,
    // Only the kind, the scanner index and the flush stamps are read
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ARD_OPB_W-1:0] op_data,
    // verilator lint_on UNUSEDSIGNAL
    input wire                  scan_take,
    input wire                  reval_start,

    output wire [             31:0] now_us,
    output wire                     fmark,
    output wire [  `ARD_RULE_W-1:0] flush_rule,
    output wire [`ARD_FT_BKT_W-1:0] scan_index,
    output wire                     flush_done,
    output wire                     reval_busy
);

  localparam BKT_W = `ARD_FT_BKT_W;
  localparam TICK_W = 9;
  localparam [TICK_W-1:0] TICK_LAST = `ARD_TICK_CYCLES - 1;
  localparam integer LAST_BUCKET = BUCKETS - 1;
  localparam [BKT_W-1:0] INDEX_LAST = LAST_BUCKET[BKT_W-1:0];
  localparam DRAIN_W = 6;
  localparam [DRAIN_W-1:0] DRAIN_START = `ARD_SLOT_TO_VERDICT - 1;

  // Sweep tracker states
  localparam TRACK_W = 2;
  localparam [TRACK_W-1:0] TRACK_IDLE = 2'd0;
  localparam [TRACK_W-1:0] TRACK_WAIT = 2'd1;
  localparam [TRACK_W-1:0] TRACK_SWEEP = 2'd2;
  localparam [TRACK_W-1:0] TRACK_DRAIN = 2'd3;

  wire                 flush_op;
  wire                 scan_first;
  wire                 scan_last;
  wire [`ARD_OP_W-1:0] op_kind;
  wire [    BKT_W-1:0] op_scan;

  assign op_kind = `ARD_OPB_KIND(op_data);
  assign op_scan = `ARD_OPB_SCAN(op_data);
  assign flush_op = op_valid && op_kind == `ARD_OP_FLUSH;
  assign scan_first = op_valid && op_kind == `ARD_OP_SCAN && op_scan == {BKT_W{1'b0}};
  assign scan_last = op_valid && op_kind == `ARD_OP_SCAN && op_scan == INDEX_LAST;

  // Microsecond tick
  reg [TICK_W-1:0] tick_reg;
  reg [      31:0] now_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      tick_reg <= {TICK_W{1'b0}};
      now_reg  <= 32'd0;
    end else if (tick_reg == TICK_LAST) begin
      tick_reg <= {TICK_W{1'b0}};
      now_reg  <= now_reg + 32'd1;
    end else begin
      tick_reg <= tick_reg + {{(TICK_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Scanner position
  reg [BKT_W-1:0] scan_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      scan_reg <= {BKT_W{1'b0}};
    end else if (scan_take) begin
      scan_reg <= scan_reg == INDEX_LAST ? {BKT_W{1'b0}} : scan_reg + {{(BKT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Flush mark and rule from the flush slot
  reg                   fmark_reg;
  reg [`ARD_RULE_W-1:0] flush_rule_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      fmark_reg      <= 1'b0;
      flush_rule_reg <= `ARD_RULE_NONE;
    end else if (flush_op) begin
      fmark_reg      <= `ARD_OPB_FMARK(op_data);
      flush_rule_reg <= `ARD_OPB_FRULE(op_data);
    end
  end

  // Full sweeps after a flush and after a revalidating commit
  reg [TRACK_W-1:0] flush_track_reg;
  reg [DRAIN_W-1:0] flush_drain_reg;
  reg [TRACK_W-1:0] reval_track_reg;
  reg [DRAIN_W-1:0] reval_drain_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      flush_track_reg <= TRACK_IDLE;
      flush_drain_reg <= {DRAIN_W{1'b0}};
    end else if (flush_op) begin
      flush_track_reg <= TRACK_WAIT;
    end else begin
      case (flush_track_reg)
        TRACK_WAIT: begin
          if (scan_first) begin
            flush_track_reg <= TRACK_SWEEP;
          end
        end
        TRACK_SWEEP: begin
          if (scan_last) begin
            flush_track_reg <= TRACK_DRAIN;
            flush_drain_reg <= DRAIN_START;
          end
        end
        TRACK_DRAIN: begin
          if (flush_drain_reg == {DRAIN_W{1'b0}}) begin
            flush_track_reg <= TRACK_IDLE;
          end else begin
            flush_drain_reg <= flush_drain_reg - {{(DRAIN_W - 1) {1'b0}}, 1'b1};
          end
        end
        default: flush_track_reg <= TRACK_IDLE;
      endcase
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      reval_track_reg <= TRACK_IDLE;
      reval_drain_reg <= {DRAIN_W{1'b0}};
    end else if (reval_start) begin
      reval_track_reg <= TRACK_WAIT;
    end else begin
      case (reval_track_reg)
        TRACK_WAIT: begin
          if (scan_first) begin
            reval_track_reg <= TRACK_SWEEP;
          end
        end
        TRACK_SWEEP: begin
          if (scan_last) begin
            reval_track_reg <= TRACK_DRAIN;
            reval_drain_reg <= DRAIN_START;
          end
        end
        TRACK_DRAIN: begin
          if (reval_drain_reg == {DRAIN_W{1'b0}}) begin
            reval_track_reg <= TRACK_IDLE;
          end else begin
            reval_drain_reg <= reval_drain_reg - {{(DRAIN_W - 1) {1'b0}}, 1'b1};
          end
        end
        default: reval_track_reg <= TRACK_IDLE;
      endcase
    end
  end

  assign now_us = now_reg;
  assign fmark = fmark_reg;
  assign flush_rule = flush_rule_reg;
  assign scan_index = scan_reg;
  assign flush_done = flush_track_reg == TRACK_DRAIN && flush_drain_reg == {DRAIN_W{1'b0}};
  assign reval_busy = reval_track_reg != TRACK_IDLE || reval_start;

endmodule
