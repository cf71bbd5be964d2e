// Host command sequencer

`include "ard_defs.vh"

module ard_ctl_cmd #(
    // Rule ids with counters in this build
    parameter CNT_RULES = `ARD_NUM_RULES
) (
    input wire aclk,
    input wire aresetn,

    input  wire        wr_en,
    input  wire [ 9:0] wr_word,
    input  wire [31:0] wr_data,
    output wire        wr_done,
    output wire        wr_error,

    input  wire [ 9:0] rd_word,
    output reg  [31:0] rd_data,

    input wire init_done,
    input wire tbl_busy,

    output reg                     epoch,
    output reg  [             1:0] policy_valid,
    output reg  [2*`ARD_GEN_W-1:0] policy_gen,
    output reg                     reval_start,
    input  wire                    reval_busy,

    output reg                    hcmd_valid,
    input  wire                   hcmd_ready,
    output reg  [  `ARD_OP_W-1:0] hcmd_kind,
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

    output reg                    cnt_clr_req,
    output wire [`ARD_RULE_W-1:0] cnt_clr_rule,
    output wire                   cnt_clr_all,
    input  wire                   cnt_clr_ack,

    output wire commit_pending,
    output wire flush_busy,
    output wire cmd_full,
    output wire cpl_valid,
    output wire clear_busy,

    output reg cpl_queued,
    output reg cpl_failed,
    output reg commit_done
);

  // Rule ids with counters
  localparam [`ARD_RULE_W-1:0] CNT_COUNT = CNT_RULES[`ARD_RULE_W-1:0];

  // Word addresses (byte offset / 4)
  localparam [9:0] WORD_CMD_DATA = 10'h0c0;
  localparam [9:0] WORD_CMD_PUSH = 10'h0d0;
  localparam [9:0] WORD_CPL_COUNT = 10'h0d4;
  localparam [9:0] WORD_CPL_POP = 10'h0d5;
  localparam [9:0] WORD_CPL_DATA = 10'h0d8;
  localparam CMD_WORDS = 13;
  localparam CPL_WORDS = 5;

  // Argument fields, as bit offsets into the staged words
  localparam ARG_SRC_LSB = 0;
  localparam ARG_DST_LSB = 32 * 4;
  localparam ARG_SPORT_LSB = 32 * 8;
  localparam ARG_DPORT_LSB = 32 * 8 + 16;
  localparam ARG_PROTO_LSB = 32 * 9;
  localparam ARG_FAM_BIT = 32 * 9 + 8;
  localparam ARG_STATE_LSB = 32 * 10;
  localparam ARG_TIMEOUT_LSB = 32 * 11;
  localparam ARG_RULE_LSB = 32 * 12;
  localparam ARG_REVAL_BIT = 32 * 12 + 16;
  localparam ARG_ALL_BIT = 32 * 12 + 17;

  localparam FIFO_DEPTH = 8;
  localparam FIFO_ADDR_W = 3;
  localparam SEQ_W = 8;
  localparam COMMIT_COUNT_W = 4;

  // Old-bank operations can still be in the slot unit's stamp register and
  // ours when the epoch flips, so the drain waits a few cycles longer than
  // the slot to verdict latency.
  localparam DRAIN_CYCLES = `ARD_SLOT_TO_VERDICT + 4;
  localparam DRAIN_W = 6;

  localparam [31:0] TIMEOUT_MIN = 32'd1000;
  localparam [31:0] TIMEOUT_MAX = 32'd3600000000;
  localparam [7:0] ICMP_ECHO_REQUEST = 8'd8;
  localparam [7:0] ICMP_ECHO_REPLY = 8'd0;
  localparam [7:0] ICMPV6_ECHO_REQUEST = 8'd128;
  localparam [7:0] ICMPV6_ECHO_REPLY = 8'd129;

  // Command entry: {rule_all, reval, rule, timeout, state, fam, proto,
  // dport, sport, dst, src, seq, opcode}
  localparam E_OPCODE_LSB = 0;
  localparam E_SEQ_LSB = E_OPCODE_LSB + `ARD_CMD_W;
  localparam E_SRC_LSB = E_SEQ_LSB + SEQ_W;
  localparam E_DST_LSB = E_SRC_LSB + `ARD_ADDR_W;
  localparam E_SPORT_LSB = E_DST_LSB + `ARD_ADDR_W;
  localparam E_DPORT_LSB = E_SPORT_LSB + 16;
  localparam E_PROTO_LSB = E_DPORT_LSB + 16;
  localparam E_FAM_BIT = E_PROTO_LSB + 8;
  localparam E_STATE_LSB = E_FAM_BIT + 1;
  localparam E_TIMEOUT_LSB = E_STATE_LSB + `ARD_ST_W;
  localparam E_RULE_LSB = E_TIMEOUT_LSB + 32;
  localparam E_REVAL_BIT = E_RULE_LSB + `ARD_RULE_W;
  localparam E_ALL_BIT = E_REVAL_BIT + 1;
  localparam ENTRY_W = E_ALL_BIT + 1;

  // Completion: {timeout, rule, age, state, seq, opcode, status}
  localparam C_STATUS_LSB = 0;
  localparam C_OPCODE_LSB = C_STATUS_LSB + `ARD_CS_W;
  localparam C_SEQ_LSB = C_OPCODE_LSB + `ARD_CMD_W;
  localparam C_STATE_LSB = C_SEQ_LSB + SEQ_W;
  localparam C_AGE_LSB = C_STATE_LSB + `ARD_ST_W;
  localparam C_RULE_LSB = C_AGE_LSB + 32;
  localparam C_TIMEOUT_LSB = C_RULE_LSB + `ARD_RULE_W;
  localparam CPL_W = C_TIMEOUT_LSB + 32;

  // Sequencer states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_DECODE = 4'd1;
  localparam [STATE_W-1:0] ST_COMMIT_WAIT = 4'd2;
  localparam [STATE_W-1:0] ST_COMMIT_SET = 4'd3;
  localparam [STATE_W-1:0] ST_COMMIT_FLIP = 4'd4;
  localparam [STATE_W-1:0] ST_COMMIT_DRAIN = 4'd5;
  localparam [STATE_W-1:0] ST_FLOW_WAIT = 4'd6;
  localparam [STATE_W-1:0] ST_FLOW_ISSUE = 4'd7;
  localparam [STATE_W-1:0] ST_FLOW_RESULT = 4'd8;
  localparam [STATE_W-1:0] ST_FLUSH_WAIT = 4'd9;
  localparam [STATE_W-1:0] ST_CLEAR = 4'd10;
  localparam [STATE_W-1:0] ST_COMPLETE = 4'd11;

  // Argument words
  reg  [  32*CMD_WORDS-1:0] cmd_data_reg;
  reg  [         SEQ_W-1:0] seq_reg;

  // Command and completion queues
  wire                      cmd_push;
  wire                      cmd_s_ready;
  wire [       ENTRY_W-1:0] cmd_entry;
  wire                      cmd_m_valid;
  wire                      cmd_pop;
  wire [       ENTRY_W-1:0] cmd_head;
  wire [     FIFO_ADDR_W:0] cmd_count;
  wire                      cpl_push;
  wire                      cpl_s_ready;
  wire [         CPL_W-1:0] cpl_entry;
  wire                      cpl_m_valid;
  wire                      cpl_pop;
  wire [         CPL_W-1:0] cpl_head;
  wire [     FIFO_ADDR_W:0] cpl_count;

  // Running command
  reg  [       STATE_W-1:0] state_reg;
  reg  [       ENTRY_W-1:0] cur_reg;
  reg  [     `ARD_CS_W-1:0] status_reg;
  reg  [     `ARD_ST_W-1:0] res_state_reg;
  reg  [              31:0] res_age_reg;
  reg  [   `ARD_RULE_W-1:0] res_rule_reg;
  reg  [              31:0] res_timeout_reg;
  reg  [       DRAIN_W-1:0] drain_reg;
  reg  [COMMIT_COUNT_W-1:0] commit_count_reg;

  wire [    `ARD_CMD_W-1:0] cur_opcode;
  wire [               7:0] cur_proto;
  wire                      cur_fam;
  wire [               7:0] cur_icmp_type;
  wire [     `ARD_ST_W-1:0] cur_state;
  wire [              31:0] cur_timeout;
  wire [   `ARD_RULE_W-1:0] cur_rule;
  wire                      cur_reval;
  wire                      cur_all;
  wire                      is_tcp;
  wire                      is_udp;
  wire                      is_echo;
  wire                      state_fits;
  wire                      timeout_fits;
  wire                      insert_ok;
  wire                      rule_ok;
  wire                      cnt_rule_ok;
  wire                      active_gen_plus;
  wire [    `ARD_GEN_W-1:0] active_gen;
  wire                      commit_push;
  wire                      commit_end;

  // Occupancy of the command queue is not shown to the host
  wire                      unused_cmd_count = &{1'b0, cmd_count};

  // Host writes
  assign cmd_push = wr_en && wr_word == WORD_CMD_PUSH && cmd_s_ready;
  assign cpl_pop = wr_en && wr_word == WORD_CPL_POP && cpl_m_valid;
  assign wr_done = wr_en;
  assign wr_error = wr_en && wr_word == WORD_CMD_PUSH && !cmd_s_ready;
  assign commit_push = cmd_push && wr_data[`ARD_CMD_W-1:0] == `ARD_CMD_COMMIT;

  integer word;
  always @(posedge aclk) begin
    if (!aresetn) begin
      cmd_data_reg <= {(32 * CMD_WORDS) {1'b0}};
    end else if (wr_en) begin
      for (word = 0; word < CMD_WORDS; word = word + 1) begin
        if (wr_word == WORD_CMD_DATA + word[9:0]) begin
          cmd_data_reg[32*word+:32] <= wr_data;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      seq_reg <= {SEQ_W{1'b0}};
    end else if (cmd_push) begin
      seq_reg <= seq_reg + 1'b1;
    end
  end

  // Pack the opcode and arguments
  assign cmd_entry = {
    cmd_data_reg[ARG_ALL_BIT],
    cmd_data_reg[ARG_REVAL_BIT],
    cmd_data_reg[ARG_RULE_LSB+:`ARD_RULE_W],
    cmd_data_reg[ARG_TIMEOUT_LSB+:32],
    cmd_data_reg[ARG_STATE_LSB+:`ARD_ST_W],
    cmd_data_reg[ARG_FAM_BIT],
    cmd_data_reg[ARG_PROTO_LSB+:8],
    cmd_data_reg[ARG_DPORT_LSB+:16],
    cmd_data_reg[ARG_SPORT_LSB+:16],
    cmd_data_reg[ARG_DST_LSB+:`ARD_ADDR_W],
    cmd_data_reg[ARG_SRC_LSB+:`ARD_ADDR_W],
    seq_reg,
    wr_data[`ARD_CMD_W-1:0]
  };

  ard_fifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_cmd_fifo (
      .clk    (aclk),
      .aresetn(aresetn),
      .s_valid(cmd_push),
      .s_ready(cmd_s_ready),
      .s_data (cmd_entry),
      .m_valid(cmd_m_valid),
      .m_ready(cmd_pop),
      .m_data (cmd_head),
      .count  (cmd_count)
  );

  ard_fifo #(
      .WIDTH (CPL_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_cpl_fifo (
      .clk    (aclk),
      .aresetn(aresetn),
      .s_valid(cpl_push),
      .s_ready(cpl_s_ready),
      .s_data (cpl_entry),
      .m_valid(cpl_m_valid),
      .m_ready(cpl_pop),
      .m_data (cpl_head),
      .count  (cpl_count)
  );

  // Fields of the running command
  assign cur_opcode = cur_reg[E_OPCODE_LSB+:`ARD_CMD_W];
  assign cur_proto = cur_reg[E_PROTO_LSB+:8];
  assign cur_fam = cur_reg[E_FAM_BIT];
  assign cur_icmp_type = cur_reg[E_DPORT_LSB+8+:8];
  assign cur_state = cur_reg[E_STATE_LSB+:`ARD_ST_W];
  assign cur_timeout = cur_reg[E_TIMEOUT_LSB+:32];
  assign cur_rule = cur_reg[E_RULE_LSB+:`ARD_RULE_W];
  assign cur_reval = cur_reg[E_REVAL_BIT];
  assign cur_all = cur_reg[E_ALL_BIT];

  // Check insert arguments here, so that a bad command never takes a slot
  assign is_tcp = cur_proto == `ARD_PROTO_TCP;
  assign is_udp = cur_proto == `ARD_PROTO_UDP;
  assign is_echo = (cur_proto == `ARD_PROTO_ICMP && !cur_fam &&
                    (cur_icmp_type == ICMP_ECHO_REQUEST || cur_icmp_type == ICMP_ECHO_REPLY)) ||
      (cur_proto == `ARD_PROTO_ICMPV6 && cur_fam &&
       (cur_icmp_type == ICMPV6_ECHO_REQUEST || cur_icmp_type == ICMPV6_ECHO_REPLY));
  assign state_fits = is_tcp ? cur_state >= `ARD_ST_SYN_SENT && cur_state <= `ARD_ST_CLOSED :
      is_udp ? cur_state == `ARD_ST_UDP_NEW || cur_state == `ARD_ST_UDP_REPLIED :
      is_echo && (cur_state == `ARD_ST_ICMP_NEW || cur_state == `ARD_ST_ICMP_REPLIED);
  assign timeout_fits = cur_timeout >= TIMEOUT_MIN && cur_timeout <= TIMEOUT_MAX;
  assign insert_ok = state_fits && timeout_fits;
  assign rule_ok = cur_rule < `ARD_NUM_RULES;
  assign cnt_rule_ok = cur_rule < CNT_COUNT;

  // Build the flow command from the running entry
  assign hcmd_key = {
    {(`ARD_KEY_W - `ARD_KEY_PROTO_LSB - 8) {1'b0}},
    cur_proto,
    cur_reg[E_DPORT_LSB+:16],
    cur_reg[E_SPORT_LSB+:16],
    cur_reg[E_DST_LSB+:`ARD_ADDR_W],
    cur_reg[E_SRC_LSB+:`ARD_ADDR_W],
    cur_fam,
    `ARD_EXC_NONE
  };
  assign hcmd_state = cur_state;
  assign hcmd_timeout = cur_timeout;
  assign hcmd_rule = cur_rule;

  assign cnt_clr_rule = cur_rule;
  assign cnt_clr_all = cur_all;

  assign active_gen = policy_gen[`ARD_GEN_W*epoch+:`ARD_GEN_W];
  assign active_gen_plus = cur_reval;

  // Sequencer
  assign cmd_pop = state_reg == ST_IDLE && cmd_m_valid && cpl_s_ready;
  assign cpl_push = state_reg == ST_COMPLETE;
  assign cpl_entry = {
    res_timeout_reg,
    res_rule_reg,
    res_age_reg,
    res_state_reg,
    cur_reg[E_SEQ_LSB+:SEQ_W],
    cur_opcode,
    status_reg
  };

  always @(posedge aclk) begin
    if (cmd_pop) begin
      cur_reg <= cmd_head;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      state_reg       <= ST_IDLE;
      status_reg      <= `ARD_CS_DONE;
      res_state_reg   <= `ARD_ST_NONE;
      res_age_reg     <= 32'd0;
      res_rule_reg    <= {`ARD_RULE_W{1'b0}};
      res_timeout_reg <= 32'd0;
      drain_reg       <= {DRAIN_W{1'b0}};
      epoch           <= 1'b0;
      policy_valid    <= 2'b00;
      policy_gen      <= {(2 * `ARD_GEN_W) {1'b0}};
      reval_start     <= 1'b0;
      hcmd_valid      <= 1'b0;
      hcmd_kind       <= `ARD_OP_NONE;
      cnt_clr_req     <= 1'b0;
    end else begin
      reval_start <= 1'b0;

      case (state_reg)
        ST_IDLE: begin
          if (cmd_pop) begin
            state_reg       <= ST_DECODE;
            status_reg      <= `ARD_CS_DONE;
            res_state_reg   <= `ARD_ST_NONE;
            res_age_reg     <= 32'd0;
            res_rule_reg    <= {`ARD_RULE_W{1'b0}};
            res_timeout_reg <= 32'd0;
          end
        end

        ST_DECODE: begin
          case (cur_opcode)
            `ARD_CMD_COMMIT: state_reg <= ST_COMMIT_WAIT;
            `ARD_CMD_FLOW_INSERT: begin
              hcmd_kind <= `ARD_OP_INSERT;
              if (insert_ok) begin
                state_reg <= ST_FLOW_WAIT;
              end else begin
                // An insert completion carries rule NONE, refused or not
                status_reg   <= `ARD_CS_BAD_CMD;
                res_rule_reg <= `ARD_RULE_NONE;
                state_reg    <= ST_COMPLETE;
              end
            end
            `ARD_CMD_FLOW_QUERY: begin
              hcmd_kind <= `ARD_OP_QUERY;
              state_reg <= ST_FLOW_WAIT;
            end
            `ARD_CMD_FLOW_DELETE: begin
              hcmd_kind <= `ARD_OP_DELETE;
              state_reg <= ST_FLOW_WAIT;
            end
            `ARD_CMD_FLOW_FLUSH: begin
              hcmd_kind <= `ARD_OP_FLUSH;
              if (rule_ok) begin
                state_reg <= ST_FLOW_WAIT;
              end else begin
                status_reg <= `ARD_CS_BAD_CMD;
                state_reg  <= ST_COMPLETE;
              end
            end
            `ARD_CMD_CNT_CLEAR: begin
              if (cnt_rule_ok || cur_all) begin
                cnt_clr_req <= 1'b1;
                state_reg   <= ST_CLEAR;
              end else begin
                status_reg <= `ARD_CS_BAD_CMD;
                state_reg  <= ST_COMPLETE;
              end
            end
            default: begin
              status_reg <= `ARD_CS_BAD_CMD;
              state_reg  <= ST_COMPLETE;
            end
          endcase
        end

        // Arm the shadow bank, flip, then drain the old bank
        ST_COMMIT_WAIT: begin
          if (init_done && !tbl_busy && !(cur_reval && reval_busy)) begin
            state_reg <= ST_COMMIT_SET;
          end
        end

        ST_COMMIT_SET: begin
          policy_valid[!epoch] <= 1'b1;
          policy_gen[`ARD_GEN_W*(!epoch)+:`ARD_GEN_W] <= active_gen + {1'b0, active_gen_plus};
          state_reg <= ST_COMMIT_FLIP;
        end

        ST_COMMIT_FLIP: begin
          epoch       <= !epoch;
          reval_start <= cur_reval;
          drain_reg   <= DRAIN_CYCLES[DRAIN_W-1:0];
          state_reg   <= ST_COMMIT_DRAIN;
        end

        ST_COMMIT_DRAIN: begin
          drain_reg <= drain_reg - 1'b1;
          if (drain_reg == {{(DRAIN_W - 1) {1'b0}}, 1'b1}) begin
            state_reg <= ST_COMPLETE;
          end
        end

        // Flow commands wait for the init sweeps
        ST_FLOW_WAIT: begin
          if (init_done) begin
            hcmd_valid <= 1'b1;
            state_reg  <= ST_FLOW_ISSUE;
          end
        end

        ST_FLOW_ISSUE: begin
          if (hcmd_ready) begin
            hcmd_valid <= 1'b0;
            state_reg  <= hcmd_kind == `ARD_OP_FLUSH ? ST_FLUSH_WAIT : ST_FLOW_RESULT;
          end
        end

        ST_FLOW_RESULT: begin
          if (hres_valid) begin
            status_reg      <= hres_status;
            res_state_reg   <= hres_state;
            res_age_reg     <= hres_age;
            res_rule_reg    <= hres_rule;
            res_timeout_reg <= hres_timeout;
            state_reg       <= ST_COMPLETE;
          end
        end

        ST_FLUSH_WAIT: begin
          if (flush_done) begin
            state_reg <= ST_COMPLETE;
          end
        end

        ST_CLEAR: begin
          if (cnt_clr_ack) begin
            cnt_clr_req <= 1'b0;
            state_reg   <= ST_COMPLETE;
          end
        end

        ST_COMPLETE: state_reg <= ST_IDLE;

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Count commits queued or running
  assign commit_end = state_reg == ST_COMPLETE && cur_opcode == `ARD_CMD_COMMIT;

  always @(posedge aclk) begin
    if (!aresetn) begin
      commit_count_reg <= {COMMIT_COUNT_W{1'b0}};
    end else if (commit_push && !commit_end) begin
      commit_count_reg <= commit_count_reg + 1'b1;
    end else if (commit_end && !commit_push) begin
      commit_count_reg <= commit_count_reg - 1'b1;
    end
  end

  // Report events for the interrupt status
  always @(posedge aclk) begin
    if (!aresetn) begin
      cpl_queued  <= 1'b0;
      cpl_failed  <= 1'b0;
      commit_done <= 1'b0;
    end else begin
      cpl_queued <= cpl_push;
      cpl_failed  <= cpl_push && (status_reg == `ARD_CS_BAD_CMD ||
          status_reg == `ARD_CS_TABLE_FULL || status_reg == `ARD_CS_BUSY ||
          status_reg == `ARD_CS_REFUSED);
      commit_done <= commit_end;
    end
  end

  assign commit_pending = commit_count_reg != {COMMIT_COUNT_W{1'b0}};
  assign flush_busy = state_reg == ST_FLUSH_WAIT ||
      (state_reg == ST_FLOW_ISSUE && hcmd_kind == `ARD_OP_FLUSH);
  assign cmd_full = !cmd_s_ready;
  assign cpl_valid = cpl_m_valid;
  assign clear_busy = cnt_clr_req;

  // Register read back
  integer read_word;
  always @(*) begin
    rd_data = 32'd0;
    for (read_word = 0; read_word < CMD_WORDS; read_word = read_word + 1) begin
      if (rd_word == WORD_CMD_DATA + read_word[9:0]) begin
        rd_data = cmd_data_reg[32*read_word+:32];
      end
    end
    if (rd_word == WORD_CPL_COUNT) begin
      rd_data = {{(31 - FIFO_ADDR_W) {1'b0}}, cpl_count};
    end else if (rd_word >= WORD_CPL_DATA && rd_word < WORD_CPL_DATA + CPL_WORDS && cpl_m_valid) begin
      case (rd_word - WORD_CPL_DATA)
        10'd0:
        rd_data = {
          16'd0,
          cpl_head[C_SEQ_LSB+:SEQ_W],
          cpl_head[C_OPCODE_LSB+:`ARD_CMD_W],
          cpl_head[C_STATUS_LSB+:`ARD_CS_W]
        };
        10'd1: rd_data = {{(32 - `ARD_ST_W) {1'b0}}, cpl_head[C_STATE_LSB+:`ARD_ST_W]};
        10'd2: rd_data = cpl_head[C_AGE_LSB+:32];
        10'd3: rd_data = {{(32 - `ARD_RULE_W) {1'b0}}, cpl_head[C_RULE_LSB+:`ARD_RULE_W]};
        default: rd_data = cpl_head[C_TIMEOUT_LSB+:32];
      endcase
    end
  end

endmodule
