// Per-rule packet and byte counters

`include "ard_defs.vh"

module ard_verdict_cnt #(
    parameter LEN_W     = 32,
    parameter NUM_RULES = `ARD_NUM_RULES
) (
    input  wire                   aclk,
    input  wire                   aresetn,
    input  wire                   upd0_valid,
    input  wire [`ARD_RULE_W-1:0] upd0_rule,
    input  wire [      LEN_W-1:0] upd0_bytes,
    input  wire                   upd1_valid,
    input  wire [`ARD_RULE_W-1:0] upd1_rule,
    input  wire [      LEN_W-1:0] upd1_bytes,
    input  wire                   cnt_rd_req,
    input  wire [`ARD_RULE_W-1:0] cnt_rd_rule,
    output wire                   cnt_rd_ack,
    output wire [          127:0] cnt_rd_data,
    input  wire                   cnt_clr_req,
    input  wire [`ARD_RULE_W-1:0] cnt_clr_rule,
    input  wire                   cnt_clr_all,
    output wire                   cnt_clr_ack,
    output wire                   cnt_init_done
);

  localparam RULE_W = `ARD_RULE_W;
  localparam [RULE_W-1:0] RULE_COUNT = NUM_RULES[RULE_W-1:0];
  localparam RAM_AW = $clog2(NUM_RULES);
  localparam [RULE_W-1:0] LAST_RULE = RULE_COUNT - 1'b1;

  // Counter word: packets in the low half, bytes in the high half. Each
  // 64-bit count is added as two 32-bit halves in consecutive stages.
  localparam WORD_W = 128;
  localparam HALF_W = 32;
  localparam PAIR_W = 2 * HALF_W;

  // Update queues
  localparam UPD_W = RULE_W + LEN_W;
  localparam UPD_DEPTH = 16;
  localparam UPD_AW = 4;

  // Host engine states
  localparam [2:0] HOST_INIT = 3'd0;
  localparam [2:0] HOST_IDLE = 3'd1;
  localparam [2:0] HOST_DRAIN = 3'd2;
  localparam [2:0] HOST_BUSY = 3'd3;
  localparam [2:0] HOST_SWEEP = 3'd4;

  // Host request kinds
  localparam [1:0] KIND_READ = 2'd0;
  localparam [1:0] KIND_CLEAR = 2'd1;
  localparam [1:0] KIND_CLEAR_ALL = 2'd2;

  wire              upd0_push;
  wire              upd0_ready;
  wire              upd0_head_valid;
  wire [ UPD_W-1:0] upd0_head;
  wire [  UPD_AW:0] upd0_count;
  wire              upd1_push;
  wire              upd1_ready;
  wire              upd1_head_valid;
  wire [ UPD_W-1:0] upd1_head;
  wire [  UPD_AW:0] upd1_count;

  reg               prefer_reg;
  reg  [       2:0] host_state_reg;
  reg  [       1:0] host_kind_reg;
  reg  [RULE_W-1:0] host_rule_reg;
  reg  [  UPD_AW:0] wait0_reg;
  reg  [  UPD_AW:0] wait1_reg;
  reg               sweep_active_reg;
  reg  [RULE_W-1:0] sweep_rule_reg;
  reg               init_done_reg;
  reg               rd_ack_reg;
  reg  [WORD_W-1:0] rd_data_reg;
  reg               clr_ack_reg;

  wire              pop0;
  wire              pop1;
  wire              ready0;
  wire              ready1;
  wire              drained;
  wire              host_due;
  wire              host_in_range;
  wire              host_issue;
  wire              sweep_issue;
  wire              host_take;
  wire              sweep_done;
  wire [  UPD_AW:0] wait0_take;
  wire [  UPD_AW:0] wait1_take;

  wire              issue_valid;
  wire [RULE_W-1:0] issue_rule;
  wire [ LEN_W-1:0] issue_bytes;
  wire              issue_inc;
  wire              issue_clear;
  wire              issue_write;
  wire              issue_last;
  wire [WORD_W-1:0] ram_rd_data;

  // Pipeline stages A to F
  reg               a_valid_reg;
  reg  [RULE_W-1:0] a_rule_reg;
  reg               a_clear_reg;
  reg               a_write_reg;
  reg               a_inc_reg;
  reg  [ LEN_W-1:0] a_bytes_reg;
  reg               a_host_reg;
  reg               a_last_reg;

  reg               b_valid_reg;
  reg  [RULE_W-1:0] b_rule_reg;
  reg               b_write_reg;
  reg               b_inc_reg;
  reg  [ LEN_W-1:0] b_bytes_reg;
  reg               b_host_reg;
  reg               b_last_reg;
  reg  [PAIR_W-1:0] b_ram_high_reg;
  reg  [PAIR_W-1:0] b_older_low_reg;
  // Only the bound checker reads the selects of the older stages here
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [       4:0] b_low_select_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [       3:0] b_high_select_reg;

  reg               c_valid_reg;
  reg  [RULE_W-1:0] c_rule_reg;
  reg               c_write_reg;
  reg               c_host_reg;
  reg               c_last_reg;
  reg  [PAIR_W-1:0] c_low_reg;
  reg               c_carry_packets_reg;
  reg               c_carry_bytes_reg;
  reg  [PAIR_W-1:0] c_high_base_reg;
  reg               c_take_ahead_reg;

  reg               d_valid_reg;
  reg  [RULE_W-1:0] d_rule_reg;
  reg               d_write_reg;
  reg               d_host_reg;
  reg               d_last_reg;
  reg  [WORD_W-1:0] d_word_reg;

  reg               e_valid_reg;
  reg  [RULE_W-1:0] e_rule_reg;
  reg  [WORD_W-1:0] e_word_reg;

  reg  [PAIR_W-1:0] f_high_reg;

  wire [PAIR_W-1:0] ram_high;
  wire [PAIR_W-1:0] d_low;
  wire [PAIR_W-1:0] d_high;
  wire [PAIR_W-1:0] e_low;
  wire [PAIR_W-1:0] e_high;
  wire [PAIR_W-1:0] f_high;
  wire [       4:1] a_match;
  wire [       4:0] a_low_select;
  wire [       3:0] a_high_select;
  wire [PAIR_W-1:0] a_older_low;
  wire [PAIR_W-1:0] b_low_base;
  wire [PAIR_W-1:0] b_high_base;
  wire [  HALF_W:0] b_packets_low;
  wire [  HALF_W:0] b_bytes_low;
  wire [PAIR_W-1:0] c_high_base;
  wire [HALF_W-1:0] c_packets_high;
  wire [HALF_W-1:0] c_bytes_high;

  // Queue updates of counted rules
  assign upd0_push = upd0_valid && upd0_rule < RULE_COUNT;
  assign upd1_push = upd1_valid && upd1_rule < RULE_COUNT;

  ard_fifo #(
      .WIDTH (UPD_W),
      .DEPTH (UPD_DEPTH),
      .ADDR_W(UPD_AW)
  ) u_upd0 (
      .clk    (aclk),
      .aresetn(aresetn),
      .s_valid(upd0_push),
      .s_ready(upd0_ready),
      .s_data ({upd0_bytes, upd0_rule}),
      .m_valid(upd0_head_valid),
      .m_ready(pop0),
      .m_data (upd0_head),
      .count  (upd0_count)
  );

  ard_fifo #(
      .WIDTH (UPD_W),
      .DEPTH (UPD_DEPTH),
      .ADDR_W(UPD_AW)
  ) u_upd1 (
      .clk    (aclk),
      .aresetn(aresetn),
      .s_valid(upd1_push),
      .s_ready(upd1_ready),
      .s_data ({upd1_bytes, upd1_rule}),
      .m_valid(upd1_head_valid),
      .m_ready(pop1),
      .m_data (upd1_head),
      .count  (upd1_count)
  );

  // Pick this cycle's operation. A host request is placed in update order:
  // the updates queued when it was taken go first, later ones wait until it
  // has issued. Ports alternate when both have an update, and the sweep takes
  // the cycles left over.
  assign drained = wait0_reg == {(UPD_AW + 1) {1'b0}} && wait1_reg == {(UPD_AW + 1) {1'b0}};
  assign host_due = host_state_reg == HOST_DRAIN && drained;
  assign host_in_range = host_rule_reg < RULE_COUNT;
  assign host_issue = host_due && host_kind_reg != KIND_CLEAR_ALL;
  assign ready0        = upd0_head_valid && !host_due &&
      !(host_state_reg == HOST_DRAIN && wait0_reg == {(UPD_AW + 1) {1'b0}});
  assign ready1        = upd1_head_valid && !host_due &&
      !(host_state_reg == HOST_DRAIN && wait1_reg == {(UPD_AW + 1) {1'b0}});
  assign pop0 = ready0 && (!ready1 || !prefer_reg);
  assign pop1 = ready1 && (!ready0 || prefer_reg);
  assign sweep_issue = sweep_active_reg && !pop0 && !pop1 && !host_issue;

  always @(posedge aclk) begin
    if (!aresetn) begin
      prefer_reg <= 1'b0;
    end else if (ready0 && ready1) begin
      prefer_reg <= !prefer_reg;
    end
  end

  assign issue_valid = pop0 || pop1 || host_issue || sweep_issue;
  assign issue_rule  = pop0 ? upd0_head[0+:RULE_W] :
                       pop1 ? upd1_head[0+:RULE_W] :
                       host_issue ? host_rule_reg : sweep_rule_reg;
  assign issue_bytes = pop0 ? upd0_head[RULE_W+:LEN_W] :
                       pop1 ? upd1_head[RULE_W+:LEN_W] : {LEN_W{1'b0}};
  assign issue_inc = pop0 || pop1;
  assign issue_clear = sweep_issue || (host_issue && (host_kind_reg == KIND_CLEAR || !host_in_range));
  assign issue_write = pop0 || pop1 || sweep_issue ||
      (host_issue && host_kind_reg == KIND_CLEAR && host_in_range);
  assign issue_last = sweep_issue && sweep_rule_reg == LAST_RULE;

  // Counter RAM
  ard_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (NUM_RULES),
      .ADDR_W(RAM_AW)
  ) u_ram (
      .clk    (aclk),
      .rd_en  (aresetn && issue_valid && !issue_clear),
      .rd_addr(issue_rule[RAM_AW-1:0]),
      .rd_data(ram_rd_data),
      .wr_en  (aresetn && d_valid_reg && d_write_reg),
      .wr_addr(d_rule_reg[RAM_AW-1:0]),
      .wr_data(d_word_reg)
  );

  // Stage A, compare with the operations ahead
  always @(posedge aclk) begin
    if (!aresetn) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= issue_valid;
    end
  end

  always @(posedge aclk) begin
    a_rule_reg  <= issue_rule;
    a_clear_reg <= issue_clear;
    a_write_reg <= issue_write;
    a_inc_reg   <= issue_inc;
    a_bytes_reg <= issue_bytes;
    a_host_reg  <= host_issue;
    a_last_reg  <= issue_last;
  end

  assign a_match[1] = b_valid_reg && b_rule_reg == a_rule_reg;
  assign a_match[2] = c_valid_reg && c_rule_reg == a_rule_reg;
  assign a_match[3] = d_valid_reg && d_rule_reg == a_rule_reg;
  assign a_match[4] = e_valid_reg && e_rule_reg == a_rule_reg;

  // The RAM misses the writes of the four operations issued just before, so
  // their results are taken from the stages that hold them, youngest first.
  // The one just ahead has only its low halves ready in stage B and hands
  // over its high halves one stage later. A clear selects nothing. Bit 0
  // selects the RAM word, the others the stages from the youngest on.
  assign a_low_select[1] = !a_clear_reg && a_match[1];
  assign a_low_select[2] = !a_clear_reg && a_match[2:1] == 2'b10;
  assign a_low_select[3] = !a_clear_reg && a_match[3:1] == 3'b100;
  assign a_low_select[4] = !a_clear_reg && a_match == 4'b1000;
  assign a_low_select[0] = !a_clear_reg && a_match == 4'b0000;

  assign a_high_select[1] = !a_clear_reg && a_match[2];
  assign a_high_select[2] = !a_clear_reg && a_match[3:2] == 2'b10;
  assign a_high_select[3] = !a_clear_reg && a_match[4:2] == 3'b100;
  assign a_high_select[0] = !a_clear_reg && a_match[4:2] == 3'b000;

  // Merge the low halves of every source but the stage just ahead one
  // cycle early, so that only a two-way choice stays in the stage B loop.
  // Each older source holds in stage B what the stage before it holds now,
  // because stage D takes its low halves from stage C unchanged.
  assign a_older_low = ({PAIR_W{a_low_select[2]}} & c_low_reg) |
      ({PAIR_W{a_low_select[3]}} & d_low) | ({PAIR_W{a_low_select[4]}} & e_low) |
      ({PAIR_W{a_low_select[0]}} & {ram_rd_data[64+:HALF_W], ram_rd_data[0+:HALF_W]});

  // Stage B, low halves
  always @(posedge aclk) begin
    if (!aresetn) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge aclk) begin
    b_rule_reg        <= a_rule_reg;
    b_write_reg       <= a_write_reg;
    b_inc_reg         <= a_inc_reg;
    b_bytes_reg       <= a_bytes_reg;
    b_host_reg        <= a_host_reg;
    b_last_reg        <= a_last_reg;
    b_ram_high_reg    <= {ram_rd_data[96+:HALF_W], ram_rd_data[32+:HALF_W]};
    b_older_low_reg   <= a_older_low;
    b_low_select_reg  <= a_low_select;
    b_high_select_reg <= a_high_select;
  end

  // Split words into low and high halves
  assign ram_high = b_ram_high_reg;
  assign d_low = {d_word_reg[64+:HALF_W], d_word_reg[0+:HALF_W]};
  assign d_high = {d_word_reg[96+:HALF_W], d_word_reg[32+:HALF_W]};
  assign e_low = {e_word_reg[64+:HALF_W], e_word_reg[0+:HALF_W]};
  assign e_high = {e_word_reg[96+:HALF_W], e_word_reg[32+:HALF_W]};
  assign f_high = f_high_reg;

  // Select the base of the update
  assign b_low_base = ({PAIR_W{b_low_select_reg[1]}} & c_low_reg) | b_older_low_reg;
  assign b_high_base = ({PAIR_W{b_high_select_reg[1]}} & d_high) |
      ({PAIR_W{b_high_select_reg[2]}} & e_high) | ({PAIR_W{b_high_select_reg[3]}} & f_high) |
      ({PAIR_W{b_high_select_reg[0]}} & ram_high);

  assign b_packets_low = {1'b0, b_low_base[0+:HALF_W]} + {{HALF_W{1'b0}}, b_inc_reg};
  assign b_bytes_low   = {1'b0, b_low_base[HALF_W+:HALF_W]} +
      {{(HALF_W + 1 - LEN_W) {1'b0}}, b_bytes_reg};

  // Stage C, high halves
  always @(posedge aclk) begin
    if (!aresetn) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge aclk) begin
    c_rule_reg          <= b_rule_reg;
    c_write_reg         <= b_write_reg;
    c_host_reg          <= b_host_reg;
    c_last_reg          <= b_last_reg;
    c_low_reg           <= {b_bytes_low[0+:HALF_W], b_packets_low[0+:HALF_W]};
    c_carry_packets_reg <= b_packets_low[HALF_W];
    c_carry_bytes_reg   <= b_bytes_low[HALF_W];
    c_high_base_reg     <= b_high_base;
    c_take_ahead_reg    <= b_low_select_reg[1];
  end

  assign c_high_base    = c_take_ahead_reg ? d_high : c_high_base_reg;
  assign c_packets_high = c_high_base[0+:HALF_W] + {{(HALF_W - 1) {1'b0}}, c_carry_packets_reg};
  assign c_bytes_high   = c_high_base[HALF_W+:HALF_W] + {{(HALF_W - 1) {1'b0}}, c_carry_bytes_reg};

  // Stage D, result and write-back
  always @(posedge aclk) begin
    if (!aresetn) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge aclk) begin
    d_rule_reg  <= c_rule_reg;
    d_write_reg <= c_write_reg;
    d_host_reg  <= c_host_reg;
    d_last_reg  <= c_last_reg;
    d_word_reg  <= {c_bytes_high, c_low_reg[HALF_W+:HALF_W], c_packets_high, c_low_reg[0+:HALF_W]};
  end

  // Stages E and F, written results kept for forwarding
  always @(posedge aclk) begin
    if (!aresetn) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
    end
  end

  always @(posedge aclk) begin
    e_rule_reg <= d_rule_reg;
    e_word_reg <= d_word_reg;
    f_high_reg <= e_high;
  end

  // Host requests
  assign host_take  = host_state_reg == HOST_IDLE && (cnt_rd_req || cnt_clr_req) && !rd_ack_reg &&
      !clr_ack_reg;
  assign sweep_done = d_valid_reg && d_last_reg;

  // A request waits for the updates queued when it is taken
  assign wait0_take = upd0_count + {{UPD_AW{1'b0}}, upd0_push && upd0_ready} -
      {{UPD_AW{1'b0}}, pop0};
  assign wait1_take = upd1_count + {{UPD_AW{1'b0}}, upd1_push && upd1_ready} -
      {{UPD_AW{1'b0}}, pop1};

  always @(posedge aclk) begin
    if (!aresetn) begin
      host_state_reg   <= HOST_INIT;
      host_kind_reg    <= KIND_READ;
      wait0_reg        <= {(UPD_AW + 1) {1'b0}};
      wait1_reg        <= {(UPD_AW + 1) {1'b0}};
      sweep_active_reg <= 1'b1;
      sweep_rule_reg   <= {RULE_W{1'b0}};
      init_done_reg    <= 1'b0;
      rd_ack_reg       <= 1'b0;
      clr_ack_reg      <= 1'b0;
    end else begin
      rd_ack_reg  <= 1'b0;
      clr_ack_reg <= 1'b0;

      // Step the host engine
      case (host_state_reg)
        HOST_INIT: begin
          if (sweep_done) begin
            host_state_reg <= HOST_IDLE;
            init_done_reg  <= 1'b1;
          end
        end
        HOST_IDLE: begin
          if (host_take) begin
            host_state_reg <= HOST_DRAIN;
            if (cnt_clr_req) begin
              host_kind_reg <= cnt_clr_all ? KIND_CLEAR_ALL : KIND_CLEAR;
            end else begin
              host_kind_reg <= KIND_READ;
            end
            wait0_reg <= wait0_take;
            wait1_reg <= wait1_take;
          end
        end
        HOST_DRAIN: begin
          if (pop0) begin
            wait0_reg <= wait0_reg - 1'b1;
          end
          if (pop1) begin
            wait1_reg <= wait1_reg - 1'b1;
          end
          if (drained) begin
            if (host_kind_reg == KIND_CLEAR_ALL) begin
              host_state_reg   <= HOST_SWEEP;
              sweep_active_reg <= 1'b1;
              sweep_rule_reg   <= {RULE_W{1'b0}};
            end else begin
              host_state_reg <= HOST_BUSY;
            end
          end
        end
        HOST_BUSY: begin
          if (d_valid_reg && d_host_reg) begin
            host_state_reg <= HOST_IDLE;
            rd_ack_reg     <= host_kind_reg == KIND_READ;
            clr_ack_reg    <= host_kind_reg != KIND_READ;
          end
        end
        HOST_SWEEP: begin
          if (sweep_done) begin
            host_state_reg <= HOST_IDLE;
            clr_ack_reg    <= 1'b1;
          end
        end
        default: begin
          host_state_reg <= HOST_IDLE;
        end
      endcase

      // Step the sweep
      if (sweep_issue) begin
        sweep_rule_reg <= sweep_rule_reg + 1'b1;
        if (sweep_rule_reg == LAST_RULE) begin
          sweep_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (host_take) begin
      host_rule_reg <= cnt_clr_req ? cnt_clr_rule : cnt_rd_rule;
    end
  end

  always @(posedge aclk) begin
    if (host_state_reg == HOST_BUSY && d_valid_reg && d_host_reg) begin
      rd_data_reg <= d_word_reg;
    end
  end

  assign cnt_rd_ack    = rd_ack_reg;
  assign cnt_rd_data   = rd_data_reg;
  assign cnt_clr_ack   = clr_ack_reg;
  assign cnt_init_done = init_done_reg;

endmodule
