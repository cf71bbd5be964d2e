// Control registers, windows and commands

`include "ard_defs.vh"

module ard_ctl #(
    // Table and counter sizes of this build, full by default
    parameter LBL_L1_DEPTH    = `ARD_LBL_L1_NODES,
    parameter LBL_L2_DEPTH    = `ARD_LBL_L2_NODES,
    parameter LBL_L3_DEPTH    = `ARD_LBL_L3_NODES,
    parameter LBL_L4_DEPTH    = `ARD_LBL_L4_NODES,
    parameter RFC_PORT_DEPTH  = `ARD_PH0_PORT_DEPTH,
    parameter RFC_PROTO_DEPTH = `ARD_PH0_PROTO_DEPTH,
    parameter RFC_T1_DEPTH    = `ARD_T1_DEPTH,
    parameter RFC_T2_DEPTH    = `ARD_T2_DEPTH,
    parameter RFC_T3_DEPTH    = `ARD_T3_DEPTH,
    parameter OVL_RULES       = `ARD_OVL_RULES,
    parameter CNT_RULES       = `ARD_NUM_RULES
) (
    input wire aclk,
    input wire aresetn,

    input  wire [`ARD_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [            31:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [`ARD_AXIL_AW-1:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [            31:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    output reg irq,

    input wire [31:0] now_us,

    output wire                    epoch,
    output wire [             1:0] policy_valid,
    output wire [2*`ARD_GEN_W-1:0] policy_gen,
    output wire                    reval_start,
    input  wire                    reval_busy,

    output wire                       tbl_req,
    output wire                       tbl_we,
    output wire                       tbl_bank,
    output wire [     `ARD_TBL_W-1:0] tbl_id,
    output wire [`ARD_TBL_ADDR_W-1:0] tbl_addr,
    output wire [`ARD_TBL_DATA_W-1:0] tbl_wdata,
    input  wire                       lbl_tbl_ack,
    input  wire [`ARD_TBL_DATA_W-1:0] lbl_tbl_rdata,
    input  wire                       rfc_tbl_ack,
    input  wire [`ARD_TBL_DATA_W-1:0] rfc_tbl_rdata,

    output reg                        ovl_we,
    output reg  [ `ARD_OVL_IDX_W-1:0] ovl_index,
    output wire [`ARD_OVL_RULE_W-1:0] ovl_wrule,
    output reg  [ `ARD_OVL_IDX_W-1:0] ovl_rd_index,
    input  wire [`ARD_OVL_RULE_W-1:0] ovl_rd_rule,

    output wire                   hcmd_valid,
    input  wire                   hcmd_ready,
    output wire [  `ARD_OP_W-1:0] hcmd_kind,
    output wire [ `ARD_KEY_W-1:0] hcmd_key,
    output wire [  `ARD_ST_W-1:0] hcmd_state,
    output wire [           31:0] hcmd_timeout,
    output wire [`ARD_RULE_W-1:0] hcmd_rule,

    input wire                   hres_valid,
    input wire [  `ARD_CS_W-1:0] hres_status,
    input wire [  `ARD_ST_W-1:0] hres_state,
    input wire [           31:0] hres_age,
    input wire [`ARD_RULE_W-1:0] hres_rule,
    input wire [           31:0] hres_timeout,
    input wire                   flush_done,
    input wire                   ftab_init_done,

    output reg                    cnt_rd_req,
    output reg  [`ARD_RULE_W-1:0] cnt_rd_rule,
    input  wire                   cnt_rd_ack,
    input  wire [          127:0] cnt_rd_data,
    output wire                   cnt_clr_req,
    output wire [`ARD_RULE_W-1:0] cnt_clr_rule,
    output wire                   cnt_clr_all,
    input  wire                   cnt_clr_ack,
    input  wire                   cnt_init_done,

    output reg  [                    31:0] hash_salt0,
    output reg  [                    31:0] hash_salt1,
    output reg  [          `ARD_ACT_W-1:0] default_action,
    output reg                             nopolicy_fwd,
    output reg                             collision_fwd,
    output reg  [                    15:0] exc_fwd,
    output wire [32*`ARD_NUM_TIMEOUTS-1:0] timeouts,
    output reg                             log_enable,

    output wire [127:0] px_key_data,
    output wire         px_key_apply,
    input  wire [  2:0] px_key_status,
    output wire [ 63:0] px_mss,
    output wire [ 15:0] px_adv_mss,
    output wire [  3:0] px_adv_wscale,
    output wire [  7:0] px_ttl,
    output wire [  7:0] px_hop_limit,
    output wire [ 15:0] px_rst_gap,
    output wire [ 31:0] px_resend,
    output wire [ 31:0] link_rate,
    output wire [ 31:0] link_slack,

    input wire [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc_slot,
    input wire [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc_ftab,
    input wire [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc_verdict
);
  // Overlay slots and rule ids with counters
  localparam [`ARD_OVL_IDX_W:0] OVL_COUNT = OVL_RULES[`ARD_OVL_IDX_W:0];
  localparam [`ARD_RULE_W-1:0] CNT_COUNT = CNT_RULES[`ARD_RULE_W-1:0];

  // Word addresses (byte offset / 4)
  localparam [9:0] WORD_ID = 10'h000;
  localparam [9:0] WORD_VERSION = 10'h001;
  localparam [9:0] WORD_STATUS = 10'h002;
  localparam [9:0] WORD_CTRL = 10'h003;
  localparam [9:0] WORD_IRQ_STATUS = 10'h004;
  localparam [9:0] WORD_IRQ_ENABLE = 10'h005;
  localparam [9:0] WORD_TIME = 10'h006;
  localparam [9:0] WORD_SALT0 = 10'h007;
  localparam [9:0] WORD_SALT1 = 10'h008;
  localparam [9:0] WORD_DEFAULT_ACTION = 10'h009;
  localparam [9:0] WORD_NOPOLICY_ACTION = 10'h00a;
  localparam [9:0] WORD_COLLISION_ACTION = 10'h00b;
  localparam [9:0] WORD_EXC_ACTION = 10'h00c;
  localparam [9:0] WORD_TIMEOUT = 10'h010;
  localparam [9:0] WORD_TBL_SEL = 10'h020;
  localparam [9:0] WORD_TBL_CMD = 10'h023;
  localparam [9:0] WORD_TBL_DATA = 10'h040;
  localparam [9:0] WORD_OVL_DATA = 10'h080;
  localparam [9:0] WORD_OVL_CMD = 10'h08c;
  localparam [9:0] WORD_CMD_DATA = 10'h0c0;
  localparam [9:0] WORD_CMD_PUSH = 10'h0d0;
  localparam [9:0] WORD_CPL_COUNT = 10'h0d4;
  localparam [9:0] WORD_CPL_POP = 10'h0d5;
  localparam [9:0] WORD_CPL_DATA = 10'h0d8;
  localparam [9:0] WORD_CNT_RULE = 10'h0e0;
  localparam [9:0] WORD_CNT_PKT_LO = 10'h0e1;
  localparam [9:0] WORD_CNT_PKT_HI = 10'h0e2;
  localparam [9:0] WORD_CNT_BYTE_LO = 10'h0e3;
  localparam [9:0] WORD_CNT_BYTE_HI = 10'h0e4;
  localparam [9:0] WORD_STAT = 10'h100;
  localparam [9:0] WORD_PX_KEY = 10'h140;
  localparam [9:0] WORD_PX_KEY_APPLY = 10'h144;
  localparam [9:0] WORD_PX_STATUS = 10'h145;
  localparam [9:0] WORD_PX_MSS = 10'h148;
  localparam [9:0] WORD_PX_LAST = 10'h153;

  localparam TBL_DATA_WORDS = 64;
  localparam OVL_WORDS = 12;
  localparam CMD_WORDS = 13;
  localparam CPL_WORDS = 5;

  // Register decode classes
  localparam CLASS_W = 3;
  localparam [CLASS_W-1:0] CLASS_NONE = 3'd0;
  localparam [CLASS_W-1:0] CLASS_LOCAL = 3'd1;
  localparam [CLASS_W-1:0] CLASS_RO = 3'd2;
  localparam [CLASS_W-1:0] CLASS_WO = 3'd3;
  localparam [CLASS_W-1:0] CLASS_TBL = 3'd4;
  localparam [CLASS_W-1:0] CLASS_TBL_WO = 3'd5;
  localparam [CLASS_W-1:0] CLASS_CMD = 3'd6;
  localparam [CLASS_W-1:0] CLASS_CMD_WO = 3'd7;

  localparam [31:0] ID_VALUE = 32'h41524431;
  localparam [31:0] VERSION_VALUE = 32'h00010000;
  localparam [31:0] SALT0_RESET = 32'h9e3779b9;
  localparam [31:0] SALT1_RESET = 32'h7f4a7c15;
  localparam [32*`ARD_NUM_TIMEOUTS-1:0] TIMEOUT_RESET = {
    32'd5000000,
    32'd30000000,
    32'd30000000,
    32'd120000000,
    32'd30000000,
    32'd10000000,
    32'd120000000,
    32'd3600000000,
    32'd60000000,
    32'd120000000
  };
  localparam [31:0] TIMEOUT_MIN = 32'd1000;
  localparam [31:0] TIMEOUT_MAX = 32'd3600000000;

  // Interrupt bits
  localparam IRQ_W = 6;
  localparam IRQ_CMD_DONE = 0;
  localparam IRQ_COMMIT_DONE = 1;
  localparam IRQ_LOG_OVERFLOW = 2;
  localparam IRQ_KEY_OVERRUN = 3;
  localparam IRQ_COLLISION = 4;
  localparam IRQ_CMD_ERROR = 5;

  // The overlay takes a set through its stages and returns a read back two
  // cycles after the index, so an OVL_CMD finishes after this many cycles.
  localparam OVL_WAIT = 4;
  localparam OVL_WAIT_W = 3;

  // Classify a word address
  function [CLASS_W-1:0] word_class;
    input [9:0] word;
    begin
      word_class = CLASS_NONE;
      if (word == WORD_ID || word == WORD_VERSION || word == WORD_STATUS || word == WORD_TIME) begin
        word_class = CLASS_RO;
      end else if (word >= WORD_CTRL && word <= WORD_EXC_ACTION) begin
        word_class = CLASS_LOCAL;
      end else if (word >= WORD_TIMEOUT && word < WORD_TIMEOUT + `ARD_NUM_TIMEOUTS) begin
        word_class = CLASS_LOCAL;
      end else if (word >= WORD_TBL_SEL && word < WORD_TBL_CMD) begin
        word_class = CLASS_TBL;
      end else if (word == WORD_TBL_CMD) begin
        word_class = CLASS_TBL_WO;
      end else if (word >= WORD_TBL_DATA && word < WORD_TBL_DATA + TBL_DATA_WORDS) begin
        word_class = CLASS_TBL;
      end else if (word >= WORD_OVL_DATA && word < WORD_OVL_DATA + OVL_WORDS) begin
        word_class = CLASS_LOCAL;
      end else if (word == WORD_OVL_CMD) begin
        word_class = CLASS_WO;
      end else if (word >= WORD_CMD_DATA && word < WORD_CMD_DATA + CMD_WORDS) begin
        word_class = CLASS_CMD;
      end else if (word == WORD_CMD_PUSH || word == WORD_CPL_POP) begin
        word_class = CLASS_CMD_WO;
      end else if (word == WORD_CPL_COUNT) begin
        word_class = CLASS_RO;
      end else if (word >= WORD_CPL_DATA && word < WORD_CPL_DATA + CPL_WORDS) begin
        word_class = CLASS_RO;
      end else if (word == WORD_CNT_RULE) begin
        word_class = CLASS_LOCAL;
      end else if (word >= WORD_CNT_PKT_LO && word <= WORD_CNT_BYTE_HI) begin
        word_class = CLASS_RO;
      end else if (word >= WORD_STAT && word < WORD_STAT + `ARD_STAT_N) begin
        word_class = CLASS_LOCAL;
      end else if (word == WORD_PX_STATUS) begin
        word_class = CLASS_RO;
      end else if (word == WORD_PX_KEY_APPLY) begin
        word_class = CLASS_WO;
      end else if (word >= WORD_PX_KEY && word < WORD_PX_KEY_APPLY) begin
        word_class = CLASS_LOCAL;
      end else if (word >= WORD_PX_MSS && word <= WORD_PX_LAST) begin
        word_class = CLASS_LOCAL;
      end
    end
  endfunction

  // Bus requests
  wire                            wr_req;
  wire [        `ARD_AXIL_AW-1:0] wr_addr;
  wire [                    31:0] wr_data;
  wire [                     3:0] wr_strb;
  reg                             wr_done;
  reg                             wr_error;
  reg                             salt_locked_reg;
  wire                            rd_req;
  wire [        `ARD_AXIL_AW-1:0] rd_addr;
  wire                            rd_error;
  reg  [                    31:0] rd_data;

  wire [                     9:0] wr_word;
  wire [             CLASS_W-1:0] wr_class;
  wire                            wr_legal;
  wire                            wr_local;
  wire                            wr_commit;
  wire [                     9:0] rd_word;
  wire [             CLASS_W-1:0] rd_class;

  // Sub-blocks
  wire                            tbl_wr_en;
  wire                            tbl_wr_done;
  wire                            tbl_wr_error;
  wire [                    31:0] tbl_rd_data;
  wire                            tbl_busy;
  wire                            cmd_wr_en;
  wire                            cmd_wr_done;
  wire                            cmd_wr_error;
  wire [                    31:0] cmd_rd_data;
  wire                            commit_pending;
  wire                            flush_busy;
  wire                            cmd_full;
  wire                            cpl_valid;
  wire                            clear_busy;
  wire                            cpl_queued;
  wire                            cpl_failed;
  wire                            commit_done;

  // Local registers
  reg                             init_done_reg;
  reg  [               IRQ_W-1:0] irq_status_reg;
  reg  [               IRQ_W-1:0] irq_enable_reg;
  wire [               IRQ_W-1:0] irq_events;
  reg  [32*`ARD_NUM_TIMEOUTS-1:0] timeouts_reg;
  wire                            timeout_fits;
  reg  [        32*OVL_WORDS-1:0] ovl_data_reg;
  reg                             ovl_busy_reg;
  reg                             ovl_read_reg;
  reg  [          OVL_WAIT_W-1:0] ovl_wait_reg;
  wire                            ovl_start;
  wire                            ovl_finish;
  reg  [         `ARD_RULE_W-1:0] cnt_rule_reg;
  reg  [                   127:0] cnt_snapshot_reg;
  wire                            cnt_rule_fits;
  wire                            ovl_slot_fits;
  wire                            cnt_start;
  wire                            cnt_finish;
  reg  [      32*`ARD_STAT_N-1:0] stat_reg;
  wire [                    31:0] status_word;
  wire [                    31:0] px_rd_data;

  ard_ctl_axil u_axil (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .wr_req        (wr_req),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_done       (wr_done),
      .wr_error      (wr_error),
      .rd_req        (rd_req),
      .rd_addr       (rd_addr),
      .rd_done       (rd_req),
      .rd_data       (rd_data),
      .rd_error      (rd_error)
  );

  // Refuse unmapped, unaligned and partial writes; a read-only register
  // ignores a write and answers OKAY
  assign wr_word = wr_addr[11:2];
  assign wr_class = word_class(wr_word);
  assign wr_legal = wr_req && wr_addr[1:0] == 2'b00 && wr_strb == 4'hf && wr_class != CLASS_NONE;
  assign wr_local = wr_legal && (wr_class == CLASS_LOCAL || wr_class == CLASS_WO);
  assign tbl_wr_en = wr_legal && (wr_class == CLASS_TBL || wr_class == CLASS_TBL_WO);
  assign cmd_wr_en = wr_legal && (wr_class == CLASS_CMD || wr_class == CLASS_CMD_WO);

  assign timeout_fits = wr_data >= TIMEOUT_MIN && wr_data <= TIMEOUT_MAX;
  assign cnt_rule_fits = wr_data[`ARD_RULE_W-1:0] < CNT_COUNT;
  assign ovl_slot_fits = {1'b0, wr_data[`ARD_OVL_IDX_W-1:0]} < OVL_COUNT;

  always @(*) begin
    wr_done  = 1'b0;
    wr_error = 1'b0;
    if (wr_req) begin
      if (!wr_legal) begin
        wr_done  = 1'b1;
        wr_error = 1'b1;
      end else if (tbl_wr_en) begin
        wr_done  = tbl_wr_done;
        wr_error = tbl_wr_error;
      end else if (cmd_wr_en) begin
        wr_done  = cmd_wr_done;
        wr_error = cmd_wr_error;
      end else if (wr_word == WORD_OVL_CMD) begin
        wr_done  = !ovl_slot_fits || ovl_finish;
        wr_error = !ovl_slot_fits;
      end else if (wr_word == WORD_CNT_RULE) begin
        wr_done  = !cnt_rule_fits || cnt_finish;
        wr_error = !cnt_rule_fits;
      end else if (wr_word >= WORD_TIMEOUT && wr_word < WORD_TIMEOUT + `ARD_NUM_TIMEOUTS) begin
        wr_done  = 1'b1;
        wr_error = !timeout_fits;
      end else if (wr_word == WORD_SALT0 || wr_word == WORD_SALT1) begin
        wr_done  = 1'b1;
        wr_error = salt_locked_reg;
      end else begin
        wr_done = 1'b1;
      end
    end
  end

  // A local register takes a write once it is accepted without error
  assign wr_commit = wr_local && wr_done && !wr_error;

  // Lock the salts at the first command, because the flow table can hold
  // entries only after a commit or a flow command, and a salt change would
  // strand them in buckets that their key no longer hashes to
  always @(posedge aclk) begin
    if (!aresetn) begin
      salt_locked_reg <= 1'b0;
    end else if (cmd_wr_en && wr_word == WORD_CMD_PUSH && cmd_wr_done && !cmd_wr_error) begin
      salt_locked_reg <= 1'b1;
    end
  end

  // Decode reads
  assign rd_word  = rd_addr[11:2];
  assign rd_class = word_class(rd_word);
  assign rd_error = rd_addr[1:0] != 2'b00 || rd_class == CLASS_NONE;

  // Table window
  ard_ctl_tbl #(
      .LBL_L1_DEPTH   (LBL_L1_DEPTH),
      .LBL_L2_DEPTH   (LBL_L2_DEPTH),
      .LBL_L3_DEPTH   (LBL_L3_DEPTH),
      .LBL_L4_DEPTH   (LBL_L4_DEPTH),
      .RFC_PORT_DEPTH (RFC_PORT_DEPTH),
      .RFC_PROTO_DEPTH(RFC_PROTO_DEPTH),
      .RFC_T1_DEPTH   (RFC_T1_DEPTH),
      .RFC_T2_DEPTH   (RFC_T2_DEPTH),
      .RFC_T3_DEPTH   (RFC_T3_DEPTH)
  ) u_tbl (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .wr_en         (tbl_wr_en),
      .wr_word       (wr_word),
      .wr_data       (wr_data),
      .wr_done       (tbl_wr_done),
      .wr_error      (tbl_wr_error),
      .rd_word       (rd_word),
      .rd_data       (tbl_rd_data),
      .active_epoch  (epoch),
      .commit_pending(commit_pending),
      .busy          (tbl_busy),
      .tbl_req       (tbl_req),
      .tbl_we        (tbl_we),
      .tbl_bank      (tbl_bank),
      .tbl_id        (tbl_id),
      .tbl_addr      (tbl_addr),
      .tbl_wdata     (tbl_wdata),
      .lbl_tbl_ack   (lbl_tbl_ack),
      .lbl_tbl_rdata (lbl_tbl_rdata),
      .rfc_tbl_ack   (rfc_tbl_ack),
      .rfc_tbl_rdata (rfc_tbl_rdata)
  );

  // Commands, completions and commit
  ard_ctl_cmd #(
      .CNT_RULES(CNT_RULES)
  ) u_cmd (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .wr_en         (cmd_wr_en),
      .wr_word       (wr_word),
      .wr_data       (wr_data),
      .wr_done       (cmd_wr_done),
      .wr_error      (cmd_wr_error),
      .rd_word       (rd_word),
      .rd_data       (cmd_rd_data),
      .init_done     (init_done_reg),
      .tbl_busy      (tbl_busy),
      .epoch         (epoch),
      .policy_valid  (policy_valid),
      .policy_gen    (policy_gen),
      .reval_start   (reval_start),
      .reval_busy    (reval_busy),
      .hcmd_valid    (hcmd_valid),
      .hcmd_ready    (hcmd_ready),
      .hcmd_kind     (hcmd_kind),
      .hcmd_key      (hcmd_key),
      .hcmd_state    (hcmd_state),
      .hcmd_timeout  (hcmd_timeout),
      .hcmd_rule     (hcmd_rule),
      .hres_valid    (hres_valid),
      .hres_status   (hres_status),
      .hres_state    (hres_state),
      .hres_age      (hres_age),
      .hres_rule     (hres_rule),
      .hres_timeout  (hres_timeout),
      .flush_done    (flush_done),
      .cnt_clr_req   (cnt_clr_req),
      .cnt_clr_rule  (cnt_clr_rule),
      .cnt_clr_all   (cnt_clr_all),
      .cnt_clr_ack   (cnt_clr_ack),
      .commit_pending(commit_pending),
      .flush_busy    (flush_busy),
      .cmd_full      (cmd_full),
      .cpl_valid     (cpl_valid),
      .clear_busy    (clear_busy),
      .cpl_queued    (cpl_queued),
      .cpl_failed    (cpl_failed),
      .commit_done   (commit_done)
  );

  // SYN proxy registers
  ard_ctl_px u_px (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .wr_en        (wr_commit && wr_word >= WORD_PX_KEY && wr_word <= WORD_PX_LAST),
      .wr_word      (wr_word),
      .wr_data      (wr_data),
      .rd_word      (rd_word),
      .rd_data      (px_rd_data),
      .px_key_data  (px_key_data),
      .px_key_apply (px_key_apply),
      .px_key_status(px_key_status),
      .px_mss       (px_mss),
      .px_adv_mss   (px_adv_mss),
      .px_adv_wscale(px_adv_wscale),
      .px_ttl       (px_ttl),
      .px_hop_limit (px_hop_limit),
      .px_rst_gap   (px_rst_gap),
      .px_resend    (px_resend),
      .link_rate    (link_rate),
      .link_slack   (link_slack)
  );

  // Configuration
  always @(posedge aclk) begin
    if (!aresetn) begin
      log_enable     <= 1'b1;
      hash_salt0     <= SALT0_RESET;
      hash_salt1     <= SALT1_RESET;
      default_action <= `ARD_ACT_DENY;
      nopolicy_fwd   <= 1'b0;
      collision_fwd  <= 1'b0;
      exc_fwd        <= 16'd0;
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else if (wr_commit) begin
      case (wr_word)
        WORD_CTRL: log_enable <= wr_data[0];
        WORD_IRQ_ENABLE: irq_enable_reg <= wr_data[IRQ_W-1:0];
        WORD_SALT0: hash_salt0 <= wr_data;
        WORD_SALT1: hash_salt1 <= wr_data;
        WORD_DEFAULT_ACTION: default_action <= wr_data[`ARD_ACT_W-1:0];
        WORD_NOPOLICY_ACTION: nopolicy_fwd <= wr_data[0];
        WORD_COLLISION_ACTION: collision_fwd <= wr_data[0];
        WORD_EXC_ACTION: exc_fwd <= wr_data[15:0];
        default: ;
      endcase
    end
  end

  integer index;
  always @(posedge aclk) begin
    if (!aresetn) begin
      timeouts_reg <= TIMEOUT_RESET;
    end else if (wr_commit) begin
      for (index = 0; index < `ARD_NUM_TIMEOUTS; index = index + 1) begin
        if (wr_word == WORD_TIMEOUT + index[9:0]) begin
          timeouts_reg[32*index+:32] <= wr_data;
        end
      end
    end
  end

  assign timeouts = timeouts_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= ftab_init_done && cnt_init_done;
    end
  end

  // Add the three sources of each statistic
  localparam INC_W = `ARD_STAT_INC_W;
  localparam SUM_W = INC_W + 2;

  reg     [SUM_W*`ARD_STAT_N-1:0] stat_sum;
  integer                         source_stat;

  always @* begin
    for (source_stat = 0; source_stat < `ARD_STAT_N; source_stat = source_stat + 1) begin
      stat_sum[SUM_W*source_stat+:SUM_W] =
          {2'b00, stat_inc_slot[INC_W*source_stat+:INC_W]} +
          {2'b00, stat_inc_ftab[INC_W*source_stat+:INC_W]} +
          {2'b00, stat_inc_verdict[INC_W*source_stat+:INC_W]};
    end
  end

  // Latch interrupt events. An event in the cycle of a clear stays set.
  assign irq_events[IRQ_CMD_DONE] = cpl_queued;
  assign irq_events[IRQ_COMMIT_DONE] = commit_done;
  assign irq_events[IRQ_LOG_OVERFLOW] = |stat_sum[SUM_W*`ARD_STAT_LOG_DROP+:SUM_W];
  assign irq_events[IRQ_KEY_OVERRUN] = |stat_sum[SUM_W*`ARD_STAT_OVERRUN0+:SUM_W] ||
      |stat_sum[SUM_W*`ARD_STAT_OVERRUN1+:SUM_W];
  assign irq_events[IRQ_COLLISION] = |stat_sum[SUM_W*`ARD_STAT_COLLISION+:SUM_W];
  assign irq_events[IRQ_CMD_ERROR] = cpl_failed;

  always @(posedge aclk) begin
    if (!aresetn) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq            <= 1'b0;
    end else begin
      if (wr_commit && wr_word == WORD_IRQ_STATUS) begin
        irq_status_reg <= (irq_status_reg & ~wr_data[IRQ_W-1:0]) | irq_events;
      end else begin
        irq_status_reg <= irq_status_reg | irq_events;
      end
      irq <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // Count statistics. The events of a clear's own cycle are kept as the
  // first count after it.
  integer stat;
  always @(posedge aclk) begin
    if (!aresetn) begin
      stat_reg <= {(32 * `ARD_STAT_N) {1'b0}};
    end else begin
      for (stat = 0; stat < `ARD_STAT_N; stat = stat + 1) begin
        if (wr_commit && wr_word == WORD_STAT + stat[9:0]) begin
          stat_reg[32*stat+:32] <= {{(32 - SUM_W) {1'b0}}, stat_sum[SUM_W*stat+:SUM_W]};
        end else begin
          stat_reg[32*stat+:32] <= stat_reg[32*stat+:32] +
              {{(32 - SUM_W) {1'b0}}, stat_sum[SUM_W*stat+:SUM_W]};
        end
      end
    end
  end

  // Run overlay slot commands
  assign ovl_start  = wr_local && wr_word == WORD_OVL_CMD && ovl_slot_fits && !ovl_busy_reg;
  assign ovl_finish = ovl_busy_reg && ovl_wait_reg == {OVL_WAIT_W{1'b0}};
  assign ovl_wrule  = ovl_data_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      ovl_busy_reg <= 1'b0;
      ovl_read_reg <= 1'b0;
      ovl_wait_reg <= {OVL_WAIT_W{1'b0}};
      ovl_we       <= 1'b0;
      ovl_index    <= {`ARD_OVL_IDX_W{1'b0}};
      ovl_rd_index <= {`ARD_OVL_IDX_W{1'b0}};
    end else begin
      ovl_we <= ovl_start && !wr_data[`ARD_OVL_IDX_W];
      if (ovl_start) begin
        ovl_busy_reg <= 1'b1;
        ovl_read_reg <= wr_data[`ARD_OVL_IDX_W];
        ovl_wait_reg <= OVL_WAIT[OVL_WAIT_W-1:0] - 1'b1;
        if (wr_data[`ARD_OVL_IDX_W]) begin
          ovl_rd_index <= wr_data[`ARD_OVL_IDX_W-1:0];
        end else begin
          ovl_index <= wr_data[`ARD_OVL_IDX_W-1:0];
        end
      end else if (ovl_finish) begin
        ovl_busy_reg <= 1'b0;
      end else if (ovl_busy_reg) begin
        ovl_wait_reg <= ovl_wait_reg - 1'b1;
      end
    end
  end

  integer ovl_word;
  always @(posedge aclk) begin
    if (!aresetn) begin
      ovl_data_reg <= {(32 * OVL_WORDS) {1'b0}};
    end else if (ovl_finish && ovl_read_reg) begin
      ovl_data_reg <= ovl_rd_rule;
    end else if (wr_commit) begin
      for (ovl_word = 0; ovl_word < OVL_WORDS; ovl_word = ovl_word + 1) begin
        if (wr_word == WORD_OVL_DATA + ovl_word[9:0]) begin
          ovl_data_reg[32*ovl_word+:32] <= wr_data;
        end
      end
    end
  end

  // Take counter snapshots, holding the CNT_RULE write until the counters
  // answer
  assign cnt_start  = wr_local && wr_word == WORD_CNT_RULE && cnt_rule_fits && !cnt_rd_req;
  assign cnt_finish = cnt_rd_req && cnt_rd_ack;

  always @(posedge aclk) begin
    if (!aresetn) begin
      cnt_rd_req       <= 1'b0;
      cnt_rd_rule      <= {`ARD_RULE_W{1'b0}};
      cnt_rule_reg     <= {`ARD_RULE_W{1'b0}};
      cnt_snapshot_reg <= 128'd0;
    end else if (cnt_start) begin
      cnt_rd_req   <= 1'b1;
      cnt_rd_rule  <= wr_data[`ARD_RULE_W-1:0];
      cnt_rule_reg <= wr_data[`ARD_RULE_W-1:0];
    end else if (cnt_finish) begin
      cnt_rd_req       <= 1'b0;
      cnt_snapshot_reg <= cnt_rd_data;
    end
  end

  // Assemble status
  assign status_word = {
    20'd0,
    cnt_rd_req || clear_busy,
    tbl_busy,
    cpl_valid,
    cmd_full,
    flush_busy,
    reval_busy,
    policy_gen[`ARD_GEN_W*epoch+:`ARD_GEN_W],
    policy_valid[epoch],
    epoch,
    commit_pending,
    init_done_reg
  };

  // Select read data
  integer read_index;
  always @(*) begin
    rd_data = 32'd0;
    case (rd_class)
      CLASS_TBL: rd_data = tbl_rd_data;
      CLASS_CMD: rd_data = cmd_rd_data;
      CLASS_RO, CLASS_LOCAL: begin
        if (rd_word >= WORD_TIMEOUT && rd_word < WORD_TIMEOUT + `ARD_NUM_TIMEOUTS) begin
          for (read_index = 0; read_index < `ARD_NUM_TIMEOUTS; read_index = read_index + 1) begin
            if (rd_word == WORD_TIMEOUT + read_index[9:0])
              rd_data = timeouts_reg[32*read_index+:32];
          end
        end else if (rd_word >= WORD_OVL_DATA && rd_word < WORD_OVL_DATA + OVL_WORDS) begin
          for (read_index = 0; read_index < OVL_WORDS; read_index = read_index + 1) begin
            if (rd_word == WORD_OVL_DATA + read_index[9:0])
              rd_data = ovl_data_reg[32*read_index+:32];
          end
        end else if (rd_word >= WORD_STAT && rd_word < WORD_STAT + `ARD_STAT_N) begin
          for (read_index = 0; read_index < `ARD_STAT_N; read_index = read_index + 1) begin
            if (rd_word == WORD_STAT + read_index[9:0]) rd_data = stat_reg[32*read_index+:32];
          end
        end else if (rd_word >= WORD_PX_KEY) begin
          rd_data = px_rd_data;
        end else if (rd_word >= WORD_CMD_PUSH) begin
          case (rd_word)
            WORD_CNT_RULE: rd_data = {{(32 - `ARD_RULE_W) {1'b0}}, cnt_rule_reg};
            WORD_CNT_PKT_LO: rd_data = cnt_snapshot_reg[31:0];
            WORD_CNT_PKT_HI: rd_data = cnt_snapshot_reg[63:32];
            WORD_CNT_BYTE_LO: rd_data = cnt_snapshot_reg[95:64];
            WORD_CNT_BYTE_HI: rd_data = cnt_snapshot_reg[127:96];
            default: rd_data = cmd_rd_data;
          endcase
        end else begin
          case (rd_word)
            WORD_ID: rd_data = ID_VALUE;
            WORD_VERSION: rd_data = VERSION_VALUE;
            WORD_STATUS: rd_data = status_word;
            WORD_CTRL: rd_data = {31'd0, log_enable};
            WORD_IRQ_STATUS: rd_data = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
            WORD_IRQ_ENABLE: rd_data = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
            WORD_TIME: rd_data = now_us;
            WORD_SALT0: rd_data = hash_salt0;
            WORD_SALT1: rd_data = hash_salt1;
            WORD_DEFAULT_ACTION: rd_data = {{(32 - `ARD_ACT_W) {1'b0}}, default_action};
            WORD_NOPOLICY_ACTION: rd_data = {31'd0, nopolicy_fwd};
            WORD_COLLISION_ACTION: rd_data = {31'd0, collision_fwd};
            WORD_EXC_ACTION: rd_data = {16'd0, exc_fwd};
            default: rd_data = 32'd0;
          endcase
        end
      end
      default:   rd_data = 32'd0;
    endcase
  end

endmodule
