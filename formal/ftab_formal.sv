// Flow table formal harness

`include "ard_defs.vh"

module ftab_formal #(
    parameter int BUCKETS = 2,
    parameter int WAYS = 2,
    parameter int TABLES = 4,
    parameter int KEYS = 3,
    parameter int TICK_GAP = 8,
    parameter int IDLE_FIRST = 0,
    parameter int IDLE_COUNT = 0,
    parameter bit PROXY = 1'b0,
    parameter int LAST_ACTION = 3,
    parameter bit SKIP_P2_NEXT = 1'b0,
    parameter int IDX_W = BUCKETS > 1 ? $clog2(BUCKETS) : 1
) (
    input logic clk,

    // Free choices of every cycle
    input logic                  op_valid,
    input logic [ `ARD_OP_W-1:0] op_kind,
    input logic [           1:0] key_select,
    input logic                  dir,
    input logic [     IDX_W-1:0] scan_bucket,
    input logic                  tick,
    input logic                  track,
    input logic [`ARD_OPB_W-1:0] op_free,
    input logic [`ARD_CLS_W-1:0] cls_data,
    input logic                  cls_valid,
    input logic [           1:0] policy_valid,
    input logic [           3:0] policy_gen,
    input logic                  nopolicy_fwd,
    input logic                  collision_fwd,
    input logic [          15:0] exc_fwd,
    input logic                  key_apply,
    input logic [`ARD_CKR_W-1:0] ck_free,

    // Free choices held from the reset cycle on
    input logic [                KEYS-1:0] family_start,
    input logic [              KEYS*2-1:0] proto_start,
    input logic [        KEYS*4*IDX_W-1:0] key_index_start,
    input logic [32*`ARD_NUM_TIMEOUTS-1:0] timeouts_start,
    input logic [                     1:0] phase_start,
    input logic [                    31:0] now_start,
    input logic                            fmark_start,
    input logic [         `ARD_RULE_W-1:0] frule_start,
    input logic [                     3:0] adv_wscale_start,
    input logic [                    15:0] rst_gap_start,
    input logic [                    31:0] resend_start
);

  localparam int BKT_W = `ARD_FT_BKT_W;
  localparam int CANON_W = `ARD_CANON_W;
  localparam int NT = `ARD_NUM_TIMEOUTS;

  // Reset in the first cycle only
  logic aresetn = 1'b0;
  logic init_done;

  always_ff @(posedge clk) begin
    aresetn <= 1'b1;
  end

  // Take each key's family, protocol and bucket in every table, and the
  // timeout registers, in the reset cycle and hold them
  logic [        KEYS-1:0] family_reg;
  logic [      KEYS*2-1:0] proto_reg;
  logic [KEYS*4*IDX_W-1:0] key_index_reg;
  logic [       32*NT-1:0] timeouts_reg;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      family_reg    <= family_start;
      proto_reg     <= proto_start;
      key_index_reg <= key_index_start;
      timeouts_reg  <= timeouts_start;
    end
  end

  // Build the keys. They differ in the low port, so they are distinct, and
  // the table compares keys only for equality, so fixed addresses lose no case.
  logic [KEYS*CANON_W-1:0] keys;

  always_comb begin
    keys = '0;
    for (int index = 0; index < KEYS; index++) begin
      logic [CANON_W-1:0] canon;
      logic [        7:0] proto;
      case (proto_reg[index*2+:2])
        2'd0: proto = `ARD_PROTO_TCP;
        2'd1: proto = `ARD_PROTO_UDP;
        default: proto = family_reg[index] ? `ARD_PROTO_ICMPV6 : `ARD_PROTO_ICMP;
      endcase
      canon = '0;
      canon[`ARD_CK_FAM_LSB] = family_reg[index];
      canon[`ARD_CK_LOPORT_LSB+:16] = 16'(index + 1);
      canon[`ARD_CK_PROTO_LSB+:8] = proto;
      keys[index*CANON_W+:CANON_W] = canon;
    end
  end

  // Rotate the slots from a free start phase
  logic [1:0] slot_reg;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      slot_reg <= phase_start;
    end else begin
      slot_reg <= slot_reg == `ARD_SLOT_MAINT ? `ARD_SLOT_PORT0 : slot_reg + 2'd1;
    end
  end

  always_comb begin
    assume (aresetn || phase_start <= `ARD_SLOT_MAINT);
  end

  // Step microsecond time by one at most once in TICK_GAP cycles
  logic [ 7:0] since_tick_reg;
  logic [31:0] now_reg;
  logic        time_moves;

  assign time_moves = aresetn && tick && since_tick_reg >= 8'(TICK_GAP);

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      since_tick_reg <= 8'd0;
      now_reg        <= now_start;
    end else if (time_moves) begin
      since_tick_reg <= 8'd0;
      now_reg        <= now_reg + 32'd1;
    end else if (since_tick_reg != 8'hff) begin
      since_tick_reg <= since_tick_reg + 8'd1;
    end
  end

  // Flip the flush mark on a flush. The next flush waits until a scan of
  // every bucket has entered after it.
  logic                   fmark_reg;
  logic [`ARD_RULE_W-1:0] frule_reg;
  logic [    BUCKETS-1:0] sweep_wait_reg;
  logic                   hop_valid;
  logic                   is_flush;
  logic                   is_scan;

  assign hop_valid = aresetn && init_done && op_valid;
  assign is_flush  = hop_valid && op_kind == `ARD_OP_FLUSH;
  assign is_scan   = hop_valid && op_kind == `ARD_OP_SCAN;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      fmark_reg      <= fmark_start;
      frule_reg      <= frule_start;
      sweep_wait_reg <= '0;
    end else if (is_flush) begin
      fmark_reg      <= !fmark_reg;
      frule_reg      <= `ARD_OPB_FRULE(op_free);
      sweep_wait_reg <= '1;
    end else if (is_scan) begin
      sweep_wait_reg[scan_bucket] <= 1'b0;
    end
  end

  always_comb begin
    if (is_flush) begin
      assume (sweep_wait_reg == '0);
    end
  end

  // Keep IDLE_COUNT cycles from cycle IDLE_FIRST after reset free of
  // operations, so that a shorter run can reach a wider distance
  logic [7:0] cycle_reg = 8'd0;

  always_ff @(posedge clk) begin
    if (cycle_reg != 8'hff) begin
      cycle_reg <= cycle_reg + 8'd1;
    end
  end

  always_comb begin
    if (int'(cycle_reg) >= IDLE_FIRST && int'(cycle_reg) < IDLE_FIRST + IDLE_COUNT) begin
      assume (!op_valid);
    end
  end

  // Allow packets in the port slots and the rest in the maintenance slot
  always_comb begin
    if (hop_valid) begin
      assume (key_select < 2'(KEYS));
      if (slot_reg == `ARD_SLOT_MAINT) begin
        assume (op_kind == `ARD_OP_SCAN || op_kind == `ARD_OP_INSERT ||
                op_kind == `ARD_OP_QUERY || op_kind == `ARD_OP_DELETE ||
                op_kind == `ARD_OP_FLUSH);
      end else begin
        assume (op_kind == `ARD_OP_PKT);
      end
    end
  end

  // Narrow the wide numbers. Time moves by at most two microseconds within
  // the depth of the proofs, so timeout registers above 15 behave as 15
  // does, and host timeouts lie around the lowest valid value of 1,000. The
  // TCP numbers keep 4 bits, so sequence wrap is left to simulation.
  always_comb begin
    for (int index = 0; index < NT; index++) begin
      assume (timeouts_start[32*index+4+:28] == '0);
    end
    assume (`ARD_OPB_HTMO(op_free) >> 4 == 32'd62);
    assume (op_free[`ARD_OPB_KEY_LSB+`ARD_KEY_SEQ_LSB+4+:28] == '0);
    assume (op_free[`ARD_OPB_KEY_LSB+`ARD_KEY_ACK_LSB+4+:28] == '0);
    assume (op_free[`ARD_OPB_KEY_LSB+`ARD_KEY_WIN_LSB+4+:12] == '0);
    assume (op_free[`ARD_OPB_KEY_LSB+`ARD_KEY_PAYLEN_LSB+4+:12] == '0);

    // Offer the actions up to LAST_ACTION, which is CHECK for the reference without the proxy
    assume (cls_data[`ARD_CLS_ACT_LSB+:`ARD_ACT_W] <= LAST_ACTION);
  end

  // Assemble the hashed operation
  logic [`ARD_OPB_W-1:0] hop_data;
  logic [   CANON_W-1:0] hop_canon;
  logic [   4*BKT_W-1:0] hop_index;
  logic [`ARD_KEY_W-1:0] key;

  always_comb begin
    hop_canon = keys[key_select*CANON_W+:CANON_W];
    key = `ARD_OPB_KEY(op_free);
    `ARD_KEY_FAM(key) = hop_canon[`ARD_CK_FAM_LSB];
    `ARD_KEY_PROTO(key) = hop_canon[`ARD_CK_PROTO_LSB+:8];
    hop_data = op_free;
    `ARD_OPB_KIND(hop_data) = op_kind;
    `ARD_OPB_PORT(hop_data) = slot_reg == `ARD_SLOT_PORT1;
    `ARD_OPB_NOW(hop_data) = now_reg;
    `ARD_OPB_FMARK(hop_data) = is_flush ? !fmark_reg : fmark_reg;
    `ARD_OPB_FRULE(hop_data) = is_flush ? `ARD_OPB_FRULE(op_free) : frule_reg;
    `ARD_OPB_KEY(hop_data) = key;
    hop_index = '0;
    for (int table_index = 0; table_index < 4; table_index++) begin
      if (op_kind == `ARD_OP_SCAN) begin
        hop_index[table_index*BKT_W+:IDX_W] = scan_bucket;
      end else begin
        hop_index[table_index*BKT_W+:IDX_W] =
            key_index_reg[(key_select*4+table_index)*IDX_W+:IDX_W];
      end
    end
  end

  // Keep packets of one port at least three cycles apart, as the unit requires
  // of its input. The slot rotation already spaces them so, and the assumption
  // keeps every run within the unit's limit should the slot order change.
  logic [1:0] port_pkt_now;
  logic [1:0] port_pkt_d1_reg;
  logic [1:0] port_pkt_d2_reg;

  assign port_pkt_now = {2{hop_valid && op_kind == `ARD_OP_PKT}} &
      (`ARD_OPB_PORT(hop_data) ? 2'b10 : 2'b01);

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      port_pkt_d1_reg <= '0;
      port_pkt_d2_reg <= '0;
    end else begin
      port_pkt_d1_reg <= port_pkt_now;
      port_pkt_d2_reg <= port_pkt_d1_reg;
    end
  end

  always_comb begin
    assume ((port_pkt_now & (port_pkt_d1_reg | port_pkt_d2_reg)) == 2'b00);
  end

  // Hold the proxy settings from reset, and apply a key in a free cycle
  logic [ 3:0] adv_wscale_reg;
  logic [15:0] rst_gap_reg;
  logic [31:0] resend_reg;
  logic        keyed_reg;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      adv_wscale_reg <= adv_wscale_start;
      rst_gap_reg    <= rst_gap_start;
      resend_reg     <= resend_start;
      keyed_reg      <= 1'b0;
    end else if (key_apply) begin
      keyed_reg <= 1'b1;
    end
  end

  // Give the unit and the reference the held settings with PROXY, and the
  // reset values without
  logic [ 3:0] px_adv_wscale;
  logic [15:0] px_rst_gap;
  logic [31:0] px_resend;

  assign px_adv_wscale = PROXY ? adv_wscale_reg : 4'd7;
  assign px_rst_gap    = PROXY ? rst_gap_reg : 16'd450;
  assign px_resend     = PROXY ? resend_reg : 32'd1000000;

  // Cookie result of each operation. The cookie of an ACK is ACK - 1, valid or not once a key
  // is applied and its step is the current or the previous one. A SYN's cookie is free,
  // because the table only passes it on.
  localparam logic [4*16-1:0] PX_MSS = {16'd1460, 16'd1440, 16'd1220, 16'd536};

  logic [`ARD_CKR_W-1:0] ck_data;
  logic                  syn_mode;
  logic [           5:0] step_before;

  always_comb begin
    logic [31:0] cookie;
    syn_mode = key[`ARD_KEY_FLAGS_LSB+`ARD_TCP_SYN] && !key[`ARD_KEY_FLAGS_LSB+`ARD_TCP_ACK];
    step_before = now_reg[`ARD_CK_TIME_SHIFT+:6] - 6'd1;
    cookie = syn_mode ? ck_free[`ARD_CKR_COOKIE_LSB+:32] : `ARD_KEY_ACK(key) - 32'd1;
    ck_data = '0;
    if (PROXY) begin
      ck_data[`ARD_CKR_COOKIE_LSB+:32] = cookie;
      ck_data[`ARD_CKR_OK_LSB] = ck_free[`ARD_CKR_OK_LSB] && !syn_mode && keyed_reg &&
          (cookie[`ARD_CK_TIME_LSB+:2] == now_reg[`ARD_CK_TIME_SHIFT+:2] ||
           cookie[`ARD_CK_TIME_LSB+:2] == step_before[1:0]);
      ck_data[`ARD_CKR_KEYED_LSB] = keyed_reg;
      ck_data[`ARD_CKR_MSS_LSB+:16] = PX_MSS[16*cookie[`ARD_CK_MSSC_LSB+:2]+:16];
      ck_data[`ARD_CKR_WS_LSB+:4] = cookie[`ARD_CK_WS_LSB+:4];
    end
  end

  // Leave out a server's SYN+ACK one or two slots behind a cookie ACK of its key, which the
  // update stage is known to take with the wrong client record or cookie. The server cannot
  // answer before the SYN to it has left.
  logic [1:0] cookie_ack_reg;
  logic [3:0] cookie_key_reg;
  logic [1:0] cookie_dir_reg;
  logic       cookie_ack_now;

  assign cookie_ack_now = hop_valid && op_kind == `ARD_OP_PKT &&
      hop_canon[`ARD_CK_PROTO_LSB+:8] == `ARD_PROTO_TCP &&
      key[`ARD_KEY_FLAGS_LSB+`ARD_TCP_ACK] && !key[`ARD_KEY_FLAGS_LSB+`ARD_TCP_SYN] &&
      !key[`ARD_KEY_FLAGS_LSB+`ARD_TCP_RST] && !key[`ARD_KEY_FLAGS_LSB+`ARD_TCP_FIN] &&
      cls_data[`ARD_CLS_ACT_LSB+:`ARD_ACT_W] == `ARD_ACT_PROXY && ck_data[`ARD_CKR_OK_LSB];

  always_ff @(posedge clk) begin
    cookie_ack_reg <= {cookie_ack_reg[0], aresetn && cookie_ack_now};
    cookie_key_reg <= {cookie_key_reg[1:0], key_select};
    cookie_dir_reg <= {cookie_dir_reg[0], dir};
  end

  always_comb begin
    for (int back = 0; back < 2; back++) begin
      if (SKIP_P2_NEXT && hop_valid && cookie_ack_reg[back] &&
          key_select == cookie_key_reg[back*2+:2] && dir != cookie_dir_reg[back]) begin
        assume (!(key[`ARD_KEY_FLAGS_LSB+`ARD_TCP_SYN] && key[`ARD_KEY_FLAGS_LSB+`ARD_TCP_ACK]));
      end
    end
  end

  // Unit under proof
  logic                                   vd_valid;
  logic                                   vd_port;
  logic [                 `ARD_SEQ_W-1:0] vd_seq;
  logic [                  `ARD_VD_W-1:0] vd_data;
  logic                                   hres_valid;
  logic [                  `ARD_CS_W-1:0] hres_status;
  logic [                  `ARD_ST_W-1:0] hres_state;
  logic [                           31:0] hres_age;
  logic [                `ARD_RULE_W-1:0] hres_rule;
  logic [                           31:0] hres_timeout;
  logic [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc;
  logic                                   desc_valid;
  logic                                   desc_port;
  logic [                  `ARD_DS_W-1:0] desc_data;

  // The unit runs without the cookie delay, so each cookie result comes with its operation.
  // Without PROXY no key is applied, so the PROXY action would act as DENY.
  ard_ftab #(
      .BUCKETS(BUCKETS),
      .WAYS   (WAYS),
      .TABLES (TABLES),
      .DELAY  (0)
  ) u_ftab (
      .aclk         (clk),
      .aresetn      (aresetn),
      .hop_valid    (hop_valid),
      .hop_data     (hop_data),
      .hop_canon    (hop_canon),
      .hop_dir      (dir),
      .hop_index    (hop_index),
      .cls_valid    (cls_valid),
      .cls_data     (cls_data),
      .policy_valid (policy_valid),
      .policy_gen   (policy_gen),
      .nopolicy_fwd (nopolicy_fwd),
      .collision_fwd(collision_fwd),
      .exc_fwd      (exc_fwd),
      .timeouts     (timeouts_reg),
      .ck_valid     (hop_valid),
      .ck_data      (ck_data),
      .px_adv_mss   (16'd1460),
      .px_adv_wscale(px_adv_wscale),
      .px_mss       (PX_MSS),
      .px_rst_gap   (px_rst_gap),
      .px_resend    (px_resend),
      .init_done    (init_done),
      .vd_valid     (vd_valid),
      .vd_port      (vd_port),
      .vd_seq       (vd_seq),
      .vd_data      (vd_data),
      .hres_valid   (hres_valid),
      .hres_status  (hres_status),
      .hres_state   (hres_state),
      .hres_age     (hres_age),
      .hres_rule    (hres_rule),
      .hres_timeout (hres_timeout),
      .desc_valid   (desc_valid),
      .desc_port    (desc_port),
      .desc_data    (desc_data),
      .stat_inc     (stat_inc)
  );

  // Entries are kept until something removes them
  ard_ftab_keep_chk u_keep_chk (
      .clk         (clk),
      .aresetn     (aresetn),
      .track       (track),
      .hop_valid   (hop_valid),
      .hop_data    (hop_data),
      .hop_canon   (hop_canon),
      .hres_valid  (hres_valid),
      .hres_status (hres_status),
      .hres_state  (hres_state),
      .hres_rule   (hres_rule),
      .hres_timeout(hres_timeout)
  );

  // Results match a table that applies the operations one at a time
  ard_ftab_seq_chk #(
      .BUCKETS(BUCKETS),
      .WAYS   (WAYS),
      .TABLES (TABLES),
      .PROXY  (PROXY)
  ) u_seq_chk (
      .clk          (clk),
      .aresetn      (aresetn),
      .hop_valid    (hop_valid),
      .hop_data     (hop_data),
      .hop_canon    (hop_canon),
      .hop_dir      (dir),
      .hop_index    (hop_index),
      .cls_data     (cls_data),
      .policy_valid (policy_valid),
      .policy_gen   (policy_gen),
      .exc_fwd      (exc_fwd),
      .timeouts     (timeouts_reg),
      .ck_data      (ck_data),
      .px_adv_mss   (16'd1460),
      .px_adv_wscale(px_adv_wscale),
      .px_mss       (PX_MSS),
      .px_rst_gap   (px_rst_gap),
      .px_resend    (px_resend),
      .init_done    (init_done),
      .vd_valid     (vd_valid),
      .vd_port      (vd_port),
      .vd_seq       (vd_seq),
      .vd_data      (vd_data),
      .hres_valid   (hres_valid),
      .hres_status  (hres_status),
      .hres_state   (hres_state),
      .hres_age     (hres_age),
      .hres_rule    (hres_rule),
      .hres_timeout (hres_timeout),
      .stat_inc     (stat_inc),
      .desc_valid   (desc_valid),
      .desc_port    (desc_port),
      .desc_data    (desc_data)
  );

  // Reach a packet hit whose result leaves in cycle 18, the last one that a proof compares,
  // so that a harness which forbids operations cannot let the bounded proofs pass unnoticed
  c_late_hit :
  cover property (@(posedge clk) aresetn && cycle_reg == 8'd18 && vd_valid &&
                  vd_data[`ARD_VD_STATE_LSB+:`ARD_ST_W] != `ARD_ST_NONE);

  // Reach a SYN to the server, a P8 and a translated verdict, so that the proxy run
  // compares them within its depth
  generate
    if (PROXY) begin : g_proxy_reach
      c_proxy_syn :
      cover property (@(posedge clk) aresetn && desc_valid &&
                      desc_data[`ARD_DS_KIND_LSB+:`ARD_DK_W] == `ARD_DK_SYN);

      c_proxy_estab :
      cover property (@(posedge clk) aresetn &&
                      stat_inc[`ARD_STAT_PX_ESTAB*`ARD_STAT_INC_W+:`ARD_STAT_INC_W] != '0);

      c_proxy_xlate :
      cover property (@(posedge clk) aresetn && vd_valid && vd_data[`ARD_VD_XLATE_LSB]);
    end
  endgenerate

endmodule
