// Slot rotation

`include "ard_defs.vh"

module ard_slot (
    input  wire                                   aclk,
    input  wire                                   aresetn,
    input  wire                                   key0_valid,
    input  wire [                 `ARD_KEY_W-1:0] key0_data,
    input  wire                                   key1_valid,
    input  wire [                 `ARD_KEY_W-1:0] key1_data,
    input  wire                                   epoch,
    input  wire [                           31:0] now_us,
    input  wire                                   fmark,
    input  wire [                `ARD_RULE_W-1:0] flush_rule,
    input  wire [              `ARD_FT_BKT_W-1:0] scan_index,
    output wire                                   scan_take,
    input  wire                                   scan_enable,
    input  wire                                   hcmd_valid,
    output wire                                   hcmd_ready,
    input  wire [                  `ARD_OP_W-1:0] hcmd_kind,
    input  wire [                 `ARD_KEY_W-1:0] hcmd_key,
    input  wire [                  `ARD_ST_W-1:0] hcmd_state,
    input  wire [                           31:0] hcmd_timeout,
    input  wire [                `ARD_RULE_W-1:0] hcmd_rule,
    output wire                                   op_valid,
    output wire [                 `ARD_OPB_W-1:0] op_data,
    output wire [                            1:0] ovr_valid,
    output wire [               2*`ARD_SEQ_W-1:0] ovr_seq,
    output wire [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc
);

  localparam OPB_W = `ARD_OPB_W;
  localparam KEY_W = `ARD_KEY_W;
  localparam RULE_W = `ARD_RULE_W;
  localparam SEQ_W = `ARD_SEQ_W;

  // Host commands take at most one maintenance slot in sixteen
  localparam GAP_W = 4;
  localparam [GAP_W-1:0] GAP_OPEN = {GAP_W{1'b1}};

  reg  [`ARD_SLOT_W-1:0] slot_reg;
  reg  [      GAP_W-1:0] gap_reg;
  reg                    op_valid_reg;
  reg  [      OPB_W-1:0] op_data_reg;
  reg                    scan_take_reg;
  reg  [      OPB_W-1:0] op_next;

  wire                   slot_port0;
  wire                   slot_port1;
  wire                   slot_maint;
  wire                   head0_valid;
  wire [      KEY_W-1:0] head0_data;
  wire                   head1_valid;
  wire [      KEY_W-1:0] head1_data;
  wire                   take0;
  wire                   take1;
  wire                   host_take;
  wire                   scan_now;
  wire                   flush_now;
  wire                   flush_ahead;
  wire                   fmark_now;
  wire [     RULE_W-1:0] frule_now;

  // Advance the rotation
  always @(posedge aclk) begin
    if (!aresetn) begin
      slot_reg <= `ARD_SLOT_PORT0;
    end else if (slot_reg == `ARD_SLOT_MAINT) begin
      slot_reg <= `ARD_SLOT_PORT0;
    end else begin
      slot_reg <= slot_reg + 1'b1;
    end
  end

  assign slot_port0 = slot_reg == `ARD_SLOT_PORT0;
  assign slot_port1 = slot_reg == `ARD_SLOT_PORT1;
  assign slot_maint = slot_reg == `ARD_SLOT_MAINT;

  // Key queues
  ard_slot_keyq u_keyq0 (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .key_valid (key0_valid),
      .key_data  (key0_data),
      .slot_here (slot_port0),
      .head_valid(head0_valid),
      .head_data (head0_data),
      .ovr_valid (ovr_valid[0]),
      .ovr_seq   (ovr_seq[0+:SEQ_W])
  );

  ard_slot_keyq u_keyq1 (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .key_valid (key1_valid),
      .key_data  (key1_data),
      .slot_here (slot_port1),
      .head_valid(head1_valid),
      .head_data (head1_data),
      .ovr_valid (ovr_valid[1]),
      .ovr_seq   (ovr_seq[SEQ_W+:SEQ_W])
  );

  // Choose the operation of this slot
  assign take0      = slot_port0 && head0_valid;
  assign take1      = slot_port1 && head1_valid;
  assign host_take  = aresetn && slot_maint && hcmd_valid && gap_reg == GAP_OPEN;
  assign scan_now   = slot_maint && !host_take && scan_enable;
  assign flush_now  = host_take && hcmd_kind == `ARD_OP_FLUSH;

  assign hcmd_ready = host_take;

  // Space host commands apart
  always @(posedge aclk) begin
    if (!aresetn) begin
      gap_reg <= GAP_OPEN;
    end else if (host_take) begin
      gap_reg <= {GAP_W{1'b0}};
    end else if (slot_maint && gap_reg != GAP_OPEN) begin
      gap_reg <= gap_reg + 1'b1;
    end
  end

  // The flush registers change one edge after the flush operation leaves,
  // so the operation right behind it takes the new mark and rule from the
  // operation register instead of the inputs.
  assign flush_ahead = op_valid_reg && `ARD_OPB_KIND(op_data_reg) == `ARD_OP_FLUSH;
  assign fmark_now   = flush_ahead ? `ARD_OPB_FMARK(op_data_reg) : fmark;
  assign frule_now   = flush_ahead ? `ARD_OPB_FRULE(op_data_reg) : flush_rule;

  // Assemble the operation
  always @(*) begin
    op_next = {OPB_W{1'b0}};
    `ARD_OPB_EPOCH(op_next)  = epoch;
    `ARD_OPB_NOW(op_next)    = now_us;
    `ARD_OPB_FMARK(op_next)  = flush_now ? !fmark_now : fmark_now;
    `ARD_OPB_FRULE(op_next)  = flush_now ? hcmd_rule : frule_now;
    `ARD_OPB_SCAN(op_next)   = scan_index;
    `ARD_OPB_HSTATE(op_next) = hcmd_state;
    `ARD_OPB_HTMO(op_next)   = hcmd_timeout;
    `ARD_OPB_HRULE(op_next)  = hcmd_rule;
    if (slot_port0) begin
      `ARD_OPB_KIND(op_next) = `ARD_OP_PKT;
      `ARD_OPB_PORT(op_next) = 1'b0;
      `ARD_OPB_KEY(op_next)  = head0_data;
    end else if (slot_port1) begin
      `ARD_OPB_KIND(op_next) = `ARD_OP_PKT;
      `ARD_OPB_PORT(op_next) = 1'b1;
      `ARD_OPB_KEY(op_next)  = head1_data;
    end else begin
      `ARD_OPB_KIND(op_next) = host_take ? hcmd_kind : `ARD_OP_SCAN;
      `ARD_OPB_PORT(op_next) = 1'b0;
      `ARD_OPB_KEY(op_next)  = hcmd_key;
    end
  end

  // Register the operation
  always @(posedge aclk) begin
    if (!aresetn) begin
      op_valid_reg  <= 1'b0;
      scan_take_reg <= 1'b0;
    end else begin
      op_valid_reg  <= take0 || take1 || host_take || scan_now;
      scan_take_reg <= scan_now;
    end
  end

  always @(posedge aclk) begin
    op_data_reg <= op_next;
  end

  assign op_valid  = op_valid_reg;
  assign op_data   = op_data_reg;
  assign scan_take = scan_take_reg;

  // Report overruns
  reg [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_fields;

  always @* begin
    stat_fields = {(`ARD_STAT_N * `ARD_STAT_INC_W) {1'b0}};
    stat_fields[`ARD_STAT_OVERRUN0*`ARD_STAT_INC_W+:`ARD_STAT_INC_W] = {
      {(`ARD_STAT_INC_W - 1) {1'b0}}, ovr_valid[0]
    };
    stat_fields[`ARD_STAT_OVERRUN1*`ARD_STAT_INC_W+:`ARD_STAT_INC_W] = {
      {(`ARD_STAT_INC_W - 1) {1'b0}}, ovr_valid[1]
    };
  end

  assign stat_inc = stat_fields;

endmodule
