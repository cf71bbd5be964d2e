// Flow table

`include "ard_defs.vh"

module ard_ftab #(
    parameter BUCKETS = `ARD_FT_BUCKETS,
    parameter WAYS    = `ARD_FT_WAYS
) (
    input wire aclk,
    input wire aresetn,

    // Hashed operation and its classification, with the scanner index in hop_index
    input wire                       hop_valid,
    // verilator lint_off UNUSEDSIGNAL
    input wire [     `ARD_OPB_W-1:0] hop_data,
    input wire [   `ARD_CANON_W-1:0] hop_canon,
    input wire                       hop_dir,
    input wire [4*`ARD_FT_BKT_W-1:0] hop_index,
    // The operation kind decides, so cls_valid is not needed
    input wire                       cls_valid,
    // verilator lint_on UNUSEDSIGNAL
    input wire [     `ARD_CLS_W-1:0] cls_data,

    // Policy and configuration
    input wire [                     1:0] policy_valid,
    input wire [        2*`ARD_GEN_W-1:0] policy_gen,
    input wire                            nopolicy_fwd,
    input wire                            collision_fwd,
    input wire [                    15:0] exc_fwd,
    input wire [32*`ARD_NUM_TIMEOUTS-1:0] timeouts,

    output wire init_done,

    // Verdicts
    output wire                  vd_valid,
    output wire                  vd_port,
    output wire [`ARD_SEQ_W-1:0] vd_seq,
    output wire [ `ARD_VD_W-1:0] vd_data,

    // Host flow command results
    output wire                   hres_valid,
    output wire [  `ARD_CS_W-1:0] hres_status,
    output wire [  `ARD_ST_W-1:0] hres_state,
    output wire [           31:0] hres_age,
    output wire [`ARD_RULE_W-1:0] hres_rule,
    output wire [           31:0] hres_timeout,

    output wire [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc
);

  localparam FE_W = `ARD_FE_W;
  localparam BK_W = WAYS * FE_W;
  localparam IMG_W = 4 * BK_W;
  localparam SLOTS = 4 * WAYS;
  localparam CANON_W = `ARD_CANON_W;
  localparam BKT_W = `ARD_FT_BKT_W;
  localparam IDX_W = BUCKETS > 1 ? $clog2(BUCKETS) : 1;
  localparam CNT_W = $clog2(WAYS + 1);
  localparam NT = `ARD_NUM_TIMEOUTS;
  localparam RULE_W = `ARD_RULE_W;
  localparam integer LAST_BUCKET = BUCKETS - 1;
  localparam [IDX_W-1:0] INDEX_LAST = LAST_BUCKET[IDX_W-1:0];

  // Operation context carried down the pipeline
  localparam C_VALID = 0;
  localparam C_PKT = 1;
  localparam C_INS = 2;
  localparam C_QRY = 3;
  localparam C_DEL = 4;
  localparam C_SCAN = 5;
  localparam C_ACC = 6;
  localparam C_PORT = 7;
  localparam C_DIR = 8;
  localparam C_EXC = 9;
  localparam C_EXCFWD = 10;
  localparam C_POLOK = 11;
  localparam C_STATELESS = 12;
  localparam C_TCP = 13;
  localparam C_UDP = 14;
  localparam C_ICMP = 15;
  localparam C_CREATE = 16;
  localparam C_SYN = 17;
  localparam C_ACK = 18;
  localparam C_RST = 19;
  localparam C_FIN = 20;
  localparam C_MATCH = 21;
  localparam C_ACT = 22;
  localparam C_BAD = 24;
  localparam C_FMARK = 25;
  localparam C_HTGE1 = 26;
  localparam C_PSEQ = 27;
  localparam C_GEN = 34;
  localparam C_SC = 36;
  localparam C_HSTATE = 40;
  localparam C_FRULE = 44;
  localparam C_RULE = 57;
  localparam C_HRULE = 70;
  localparam C_NOW = 83;
  localparam C_SEQ = 115;
  localparam C_ACKNO = 147;
  localparam C_END = 179;
  localparam C_HTMO = 211;
  localparam C_WIN = 243;
  localparam CTX_W = 259;
  localparam CTX_CTRL_W = 7;

  // Relations to the operations ahead, found when this one enters
  localparam R_CEQ1 = 0;
  localparam R_CEQ2 = 1;
  localparam R_CEQ3 = 2;
  localparam R_SIDE1 = 3;
  localparam R_SIDE2 = 4;
  localparam R_LATE1 = 5;
  localparam R_LATE2 = 6;
  localparam R_LATE3 = 7;
  localparam R_IDX1 = 8;
  localparam R_IDX2 = 12;
  localparam R_IDX3 = 16;
  localparam R_IDX4 = 20;
  localparam R_IDX5 = 24;
  localparam R_IDX6 = 28;
  localparam R_CEQ4 = 32;
  localparam R_LATE4 = 33;
  localparam REL_W = 34;

  integer             table_index;
  integer             slot;

  // Init sweep
  reg                 init_busy_reg;
  reg                 init_done_reg;
  reg     [IDX_W-1:0] init_index_reg;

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

  // Registered configuration
  reg [32*NT-1:0] timeouts_reg;
  reg [   NT-1:0] timeouts_ge1_reg;
  reg [   NT-1:0] timeouts_ge2_reg;

  integer state_index;

  always @(posedge aclk) begin
    timeouts_reg <= timeouts;
    for (state_index = 0; state_index < NT; state_index = state_index + 1) begin
      timeouts_ge1_reg[state_index] <= timeouts[32*state_index+:32] != 32'd0;
      timeouts_ge2_reg[state_index] <= |timeouts[32*state_index+1+:31];
    end
  end

  // Decode the operation, whose addresses and ports arrive in the canonical key
  // verilator lint_off UNUSEDSIGNAL
  wire [`ARD_KEY_W-1:0] key;
  wire [ `ARD_OP_W-1:0] kind;
  wire                  epoch;
  wire [           7:0] proto;
  wire                  family;
  wire [           7:0] icmp_type;
  wire [           7:0] flags;
  // verilator lint_on UNUSEDSIGNAL
  wire                  echo;
  wire                  echo_request;
  wire                  lone_syn;
  wire [`ARD_EXC_W-1:0] exc;
  wire [ `ARD_ST_W-1:0] host_state;
  wire [          31:0] host_tmo;
  wire                  state_fits;
  wire                  tmo_fits;
  reg  [     CTX_W-1:0] ctx_f0;

  assign key = `ARD_OPB_KEY(hop_data);
  assign kind = `ARD_OPB_KIND(hop_data);
  assign epoch = `ARD_OPB_EPOCH(hop_data);
  assign proto = `ARD_KEY_PROTO(key);
  assign family = `ARD_KEY_FAM(key);
  assign icmp_type = key[`ARD_KEY_DPORT_LSB+8+:8];
  assign flags = `ARD_KEY_FLAGS(key);
  assign exc = `ARD_KEY_EXC(key);
  assign echo = (proto == `ARD_PROTO_ICMP && !family && (icmp_type == 8'd8 || icmp_type == 8'd0)) ||
      (proto == `ARD_PROTO_ICMPV6 && family && (icmp_type == 8'd128 || icmp_type == 8'd129));
  assign echo_request = echo && (icmp_type == 8'd8 || icmp_type == 8'd128);
  assign lone_syn = flags[`ARD_TCP_SYN] && !flags[`ARD_TCP_ACK] && !flags[`ARD_TCP_RST] &&
      !flags[`ARD_TCP_FIN];

  // Check host insert arguments
  assign host_state = `ARD_OPB_HSTATE(hop_data);
  assign host_tmo = `ARD_OPB_HTMO(hop_data);
  assign state_fits = (proto == `ARD_PROTO_TCP && host_state >= `ARD_ST_SYN_SENT &&
      host_state <= `ARD_ST_CLOSED) || (proto == `ARD_PROTO_UDP &&
      (host_state == `ARD_ST_UDP_NEW || host_state == `ARD_ST_UDP_REPLIED)) ||
      (echo && (host_state == `ARD_ST_ICMP_NEW || host_state == `ARD_ST_ICMP_REPLIED));
  assign tmo_fits = host_tmo >= 32'd1000 && host_tmo <= 32'd3600000000;

  always @* begin
    ctx_f0 = {CTX_W{1'b0}};
    ctx_f0[C_VALID] = hop_valid;
    ctx_f0[C_PKT] = hop_valid && kind == `ARD_OP_PKT;
    ctx_f0[C_INS] = hop_valid && kind == `ARD_OP_INSERT;
    ctx_f0[C_QRY] = hop_valid && kind == `ARD_OP_QUERY;
    ctx_f0[C_DEL] = hop_valid && kind == `ARD_OP_DELETE;
    ctx_f0[C_SCAN] = hop_valid && kind == `ARD_OP_SCAN;
    ctx_f0[C_ACC] = hop_valid && init_done_reg;
    ctx_f0[C_PORT] = `ARD_OPB_PORT(hop_data);
    ctx_f0[C_DIR] = hop_dir;
    ctx_f0[C_EXC] = exc != `ARD_EXC_NONE;
    ctx_f0[C_EXCFWD] = exc_fwd[exc];
    ctx_f0[C_POLOK] = policy_valid[epoch];
    ctx_f0[C_STATELESS] =
    `ARD_KEY_FRAG(key)
    || !(proto == `ARD_PROTO_TCP || proto == `ARD_PROTO_UDP || echo);
    ctx_f0[C_TCP] = proto == `ARD_PROTO_TCP;
    ctx_f0[C_UDP] = proto == `ARD_PROTO_UDP;
    ctx_f0[C_ICMP] = echo;
    ctx_f0[C_CREATE] = (proto == `ARD_PROTO_TCP && lone_syn) || proto == `ARD_PROTO_UDP ||
        echo_request;
    ctx_f0[C_SYN] = flags[`ARD_TCP_SYN];
    ctx_f0[C_ACK] = flags[`ARD_TCP_ACK];
    ctx_f0[C_RST] = flags[`ARD_TCP_RST];
    ctx_f0[C_FIN] = flags[`ARD_TCP_FIN];
    ctx_f0[C_MATCH] = cls_data[`ARD_CLS_MATCH_LSB];
    ctx_f0[C_ACT+:`ARD_ACT_W] = cls_data[`ARD_CLS_ACT_LSB+:`ARD_ACT_W];
    ctx_f0[C_BAD] = !(state_fits && tmo_fits);
    ctx_f0[C_FMARK] = `ARD_OPB_FMARK(hop_data);
    ctx_f0[C_HTGE1] = host_tmo != 32'd0;
    ctx_f0[C_PSEQ+:`ARD_SEQ_W] = `ARD_KEY_PSEQ(key);
    ctx_f0[C_GEN+:`ARD_GEN_W] = policy_gen[epoch*`ARD_GEN_W+:`ARD_GEN_W];
    ctx_f0[C_SC+:4] = `ARD_KEY_WSOK(key) ? `ARD_KEY_WSCALE(key) : 4'd0;
    ctx_f0[C_HSTATE+:`ARD_ST_W] = host_state;
    ctx_f0[C_FRULE+:RULE_W] = `ARD_OPB_FRULE(hop_data);
    ctx_f0[C_RULE+:RULE_W] = cls_data[`ARD_CLS_RULE_LSB+:RULE_W];
    ctx_f0[C_HRULE+:RULE_W] = `ARD_OPB_HRULE(hop_data);
    ctx_f0[C_NOW+:32] = `ARD_OPB_NOW(hop_data);
    ctx_f0[C_SEQ+:32] = `ARD_KEY_SEQ(key);
    ctx_f0[C_ACKNO+:32] = `ARD_KEY_ACK(key);
    ctx_f0[C_END+:32] = {16'd0, `ARD_KEY_PAYLEN(key)};
    ctx_f0[C_HTMO+:32] = host_tmo;
    ctx_f0[C_WIN+:16] = `ARD_KEY_WIN(key);
  end

  // Pipeline registers from entry to the update stage
  reg  [     CTX_W-1:0] ctx_f1;
  reg  [     CTX_W-1:0] ctx_f2;
  reg  [     CTX_W-1:0] ctx_f3;
  reg  [     CTX_W-1:0] ctx_f4;
  reg  [     CTX_W-1:0] ctx_u;
  reg  [   CANON_W-1:0] canon_f1;
  reg  [   CANON_W-1:0] canon_f2;
  reg  [   CANON_W-1:0] canon_f3;
  reg  [   CANON_W-1:0] canon_f4;
  reg  [   CANON_W-1:0] canon_u;
  reg  [   4*BKT_W-1:0] index_f1;
  reg  [   4*BKT_W-1:0] index_f2;
  reg  [   4*BKT_W-1:0] index_f3;
  reg  [   4*BKT_W-1:0] index_f4;
  reg  [   4*BKT_W-1:0] index_u;
  reg  [     REL_W-1:0] rel_f1;
  reg  [     REL_W-1:0] rel_f2;
  reg  [     REL_W-1:0] rel_f3;
  reg  [     REL_W-1:0] rel_f4;
  reg  [     REL_W-1:0] rel_u;

  // Write-back registers of the update stage, and the same one cycle older
  reg  [           3:0] wb_wen;
  reg  [   4*BKT_W-1:0] wb_index;
  reg  [     IMG_W-1:0] wb_base;
  wire [     IMG_W-1:0] wb_image;
  reg  [     SLOTS-1:0] wb_way;
  reg                   wb_scan;
  reg  [     SLOTS-1:0] wb_scan_live;
  reg                   wb_scan_fmark;
  reg  [`ARD_GEN_W-1:0] wb_scan_gen;
  reg                   wb_new_key;
  reg  [      FE_W-1:0] wb_entry;
  reg                   wb_updated;
  reg                   wb_created;
  reg                   wb_host;
  reg  [           1:0] wb_wr_end;
  reg  [           1:0] wb_wr_maxend;
  reg  [           1:0] wb_wr_maxwin;
  reg  [           1:0] wb_wr_scale;
  reg  [           1:0] wb_wr_finend;
  reg  [           1:0] wb_live_at;
  reg                   wb_seen_fresh;
  reg                   wb_tmo_set;
  reg  [ `ARD_ST_W-1:0] wb_tmo_state;
  reg                   wb_tmo_ge1;
  reg                   wb_tmo_ge2;
  reg  [           3:0] wb2_wen;
  reg  [     IMG_W-1:0] wb2_image;

  ard_ftab_merge #(
      .WAYS(WAYS)
  ) u_merge (
      .base      (wb_base),
      .way       (wb_way),
      .entry     (wb_entry),
      .scan      (wb_scan),
      .scan_live (wb_scan_live),
      .scan_fmark(wb_scan_fmark),
      .scan_gen  (wb_scan_gen),
      .image     (wb_image)
  );

  // Relate the entering operation to those ahead
  reg [REL_W-1:0] rel_f0;

  function [3:0] index_equal;
    input [4*BKT_W-1:0] index_a;
    input [4*BKT_W-1:0] index_b;
    integer table_number;
    begin
      index_equal = 4'b0000;
      for (table_number = 0; table_number < 4; table_number = table_number + 1) begin
        index_equal[table_number] = index_a[table_number*BKT_W+:IDX_W] ==
            index_b[table_number*BKT_W+:IDX_W];
      end
    end
  endfunction

  always @* begin
    rel_f0 = {REL_W{1'b0}};
    rel_f0[R_CEQ1] = hop_canon == canon_f1;
    rel_f0[R_CEQ2] = hop_canon == canon_f2;
    rel_f0[R_CEQ3] = hop_canon == canon_f3;
    rel_f0[R_CEQ4] = hop_canon == canon_f4;
    rel_f0[R_SIDE1] = hop_dir == ctx_f1[C_DIR];
    rel_f0[R_SIDE2] = hop_dir == ctx_f2[C_DIR];
    rel_f0[R_LATE1] = ctx_f1[C_VALID] && ctx_f0[C_NOW+:32] != ctx_f1[C_NOW+:32];
    rel_f0[R_LATE2] = ctx_f0[C_NOW+:32] != ctx_f2[C_NOW+:32];
    rel_f0[R_LATE3] = ctx_f0[C_NOW+:32] != ctx_f3[C_NOW+:32];
    rel_f0[R_LATE4] = ctx_f0[C_NOW+:32] != ctx_f4[C_NOW+:32];
    rel_f0[R_IDX1+:4] = index_equal(hop_index, index_f1);
    rel_f0[R_IDX2+:4] = index_equal(hop_index, index_f2);
    rel_f0[R_IDX3+:4] = index_equal(hop_index, index_f3);
    rel_f0[R_IDX4+:4] = index_equal(hop_index, index_f4);
    rel_f0[R_IDX5+:4] = index_equal(hop_index, index_u);
    rel_f0[R_IDX6+:4] = index_equal(hop_index, wb_index);
  end

  always @(posedge aclk) begin
    ctx_f1 <= ctx_f0;
    ctx_f2 <= ctx_f1;
    ctx_f2[C_END+:32] <= ctx_f1[C_SEQ+:32] + ctx_f1[C_END+:32] + {31'd0, ctx_f1[C_SYN]} +
        {31'd0, ctx_f1[C_FIN]};
    ctx_f3 <= ctx_f2;
    ctx_f4 <= ctx_f3;
    ctx_u <= ctx_f4;
    canon_f1 <= hop_canon;
    canon_f2 <= canon_f1;
    canon_f3 <= canon_f2;
    canon_f4 <= canon_f3;
    canon_u <= canon_f4;
    index_f1 <= hop_index;
    index_f2 <= index_f1;
    index_f3 <= index_f2;
    index_f4 <= index_f3;
    index_u <= index_f4;
    rel_f1 <= rel_f0;
    rel_f2 <= rel_f1;
    rel_f3 <= rel_f2;
    rel_f4 <= rel_f3;
    rel_u <= rel_f4;
    if (!aresetn) begin
      ctx_f1[CTX_CTRL_W-1:0] <= {CTX_CTRL_W{1'b0}};
      ctx_f2[CTX_CTRL_W-1:0] <= {CTX_CTRL_W{1'b0}};
      ctx_f3[CTX_CTRL_W-1:0] <= {CTX_CTRL_W{1'b0}};
      ctx_f4[CTX_CTRL_W-1:0] <= {CTX_CTRL_W{1'b0}};
      ctx_u[CTX_CTRL_W-1:0]  <= {CTX_CTRL_W{1'b0}};
    end
  end

  // Bucket RAMs, one per table, swept empty after reset
  wire [  IMG_W-1:0] ram_rd_data;
  wire [        3:0] ram_wr_en;
  wire [4*IDX_W-1:0] ram_wr_addr;
  wire [  IMG_W-1:0] ram_wr_data;

  genvar table_gen;
  generate
    for (table_gen = 0; table_gen < 4; table_gen = table_gen + 1) begin : g_table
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
          .rd_addr(hop_index[table_gen*BKT_W+:IDX_W]),
          .rd_data(ram_rd_data[table_gen*BK_W+:BK_W]),
          .wr_en  (ram_wr_en[table_gen]),
          .wr_addr(ram_wr_addr[table_gen*IDX_W+:IDX_W]),
          .wr_data(ram_wr_data[table_gen*BK_W+:BK_W])
      );
    end
  endgenerate

  // Take the two writes the read missed. A write leaves one cycle after the update stage
  // and the RAM returns old data on a same-cycle write, so two are still in flight here.
  reg [IMG_W-1:0] images_f1;
  reg [IMG_W-1:0] images_f2;

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      if (wb_wen[table_index] && rel_f1[R_IDX5+table_index]) begin
        images_f1[table_index*BK_W+:BK_W] = wb_image[table_index*BK_W+:BK_W];
      end else if (wb2_wen[table_index] && rel_f1[R_IDX6+table_index]) begin
        images_f1[table_index*BK_W+:BK_W] = wb2_image[table_index*BK_W+:BK_W];
      end else begin
        images_f1[table_index*BK_W+:BK_W] = ram_rd_data[table_index*BK_W+:BK_W];
      end
    end
  end

  always @(posedge aclk) begin
    images_f2 <= images_f1;
  end

  // Valid bits of the last written images
  reg [SLOTS-1:0] wb_valid;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      wb_valid[slot] = wb_image[slot*FE_W+`ARD_FE_VALID_LSB];
    end
  end

  // Flag every way, then correct the flags for the write four ahead
  reg  [IMG_W-1:0] images_f2_fwd;
  reg  [IMG_W-1:0] images_f3;
  wire [SLOTS-1:0] key_equal_f2;
  wire [SLOTS-1:0] live_f2;
  wire [SLOTS-1:0] live_ahead_f2;
  wire [SLOTS-1:0] key_equal_f2_fix;
  wire [SLOTS-1:0] live_f2_fix;
  wire [SLOTS-1:0] live_ahead_f2_fix;
  reg  [SLOTS-1:0] key_equal_f3;
  reg  [SLOTS-1:0] live_f3;
  reg  [SLOTS-1:0] live_ahead_f3;

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      if (wb_wen[table_index] && rel_f2[R_IDX4+table_index]) begin
        images_f2_fwd[table_index*BK_W+:BK_W] = wb_image[table_index*BK_W+:BK_W];
      end else begin
        images_f2_fwd[table_index*BK_W+:BK_W] = images_f2[table_index*BK_W+:BK_W];
      end
    end
  end

  ard_ftab_look #(
      .WAYS(WAYS)
  ) u_look (
      .images    (images_f2),
      .canon     (canon_f2),
      .now       (ctx_f2[C_NOW+:32]),
      .now_ahead (ctx_f2[C_NOW+:32] - {31'd0, rel_f2[R_LATE1]}),
      .frule     (ctx_f2[C_FRULE+:RULE_W]),
      .fmark     (ctx_f2[C_FMARK]),
      .key_equal (key_equal_f2),
      .live      (live_f2),
      .live_ahead(live_ahead_f2)
  );

  ard_ftab_fix #(
      .WAYS(WAYS)
  ) u_fix_f2 (
      .key_equal_in  (key_equal_f2),
      .live_in       (live_f2),
      .live_ahead_in (live_ahead_f2),
      .same_bucket   (wb_wen & rel_f2[R_IDX4+:4]),
      .wr_way        (wb_way),
      .wr_scan       (wb_scan),
      .wr_new_key    (wb_new_key),
      .wr_live_at    (wb_live_at),
      .wr_rule       (wb_entry[`ARD_FE_RULE_LSB+:RULE_W]),
      .wr_fmark      (wb_entry[`ARD_FE_FMARK_LSB]),
      .wr_valid      (wb_valid),
      .key_same      (rel_f2[R_CEQ4]),
      .late          (rel_f2[R_LATE4]),
      .late_ahead    (rel_f2[R_LATE4] && !rel_f2[R_LATE1]),
      .frule         (ctx_f2[C_FRULE+:RULE_W]),
      .fmark         (ctx_f2[C_FMARK]),
      .key_equal_out (key_equal_f2_fix),
      .live_out      (live_f2_fix),
      .live_ahead_out(live_ahead_f2_fix)
  );

  always @(posedge aclk) begin
    images_f3     <= images_f2_fwd;
    key_equal_f3  <= key_equal_f2_fix;
    live_f3       <= live_f2_fix;
    live_ahead_f3 <= live_ahead_f2_fix;
  end

  // Take the write three ahead and find the candidate entry
  reg  [IMG_W-1:0] images_f3_fwd;
  wire [SLOTS-1:0] key_equal_f3_fix;
  wire [SLOTS-1:0] live_f3_fix;
  wire [SLOTS-1:0] live_ahead_f3_fix;
  wire [SLOTS-1:0] cand_f3;
  wire [ FE_W-1:0] cand_entry_f3;
  wire [ 3*32-1:0] wins_f3;
  wire [ 3*32-1:0] wins_min1_f3;
  wire [ 3*32-1:0] end_limit_f3;
  wire [ 3*32-1:0] ack_limit_f3;
  wire [      3:0] scale_two_ahead;
  wire [      3:0] scale_one_ahead;

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      if (wb_wen[table_index] && rel_f3[R_IDX3+table_index]) begin
        images_f3_fwd[table_index*BK_W+:BK_W] = wb_image[table_index*BK_W+:BK_W];
      end else begin
        images_f3_fwd[table_index*BK_W+:BK_W] = images_f3[table_index*BK_W+:BK_W];
      end
    end
  end

  ard_ftab_fix #(
      .WAYS(WAYS)
  ) u_fix_f3 (
      .key_equal_in  (key_equal_f3),
      .live_in       (live_f3),
      .live_ahead_in (live_ahead_f3),
      .same_bucket   (wb_wen & rel_f3[R_IDX3+:4]),
      .wr_way        (wb_way),
      .wr_scan       (wb_scan),
      .wr_new_key    (wb_new_key),
      .wr_live_at    (wb_live_at),
      .wr_rule       (wb_entry[`ARD_FE_RULE_LSB+:RULE_W]),
      .wr_fmark      (wb_entry[`ARD_FE_FMARK_LSB]),
      .wr_valid      (wb_valid),
      .key_same      (rel_f3[R_CEQ3]),
      .late          (rel_f3[R_LATE3]),
      .late_ahead    (rel_f3[R_LATE3] && !rel_f3[R_LATE1]),
      .frule         (ctx_f3[C_FRULE+:RULE_W]),
      .fmark         (ctx_f3[C_FMARK]),
      .key_equal_out (key_equal_f3_fix),
      .live_out      (live_f3_fix),
      .live_ahead_out(live_ahead_f3_fix)
  );

  // Scales that the operations two and one ahead would leave on this side
  assign scale_two_ahead = ctx_u[C_INS] ? 4'd14 : (rel_f3[R_SIDE2] ? ctx_u[C_SC+:4] : 4'd0);
  assign scale_one_ahead = ctx_f4[C_INS] ? 4'd14 : (rel_f3[R_SIDE1] ? ctx_f4[C_SC+:4] : 4'd0);

  ard_ftab_cand #(
      .WAYS(WAYS)
  ) u_cand (
      .images         (images_f3_fwd),
      .key_equal      (key_equal_f3_fix),
      .live_ahead     (live_ahead_f3_fix),
      .side           (ctx_f3[C_DIR]),
      .syn            (ctx_f3[C_SYN]),
      .win            (ctx_f3[C_WIN+:16]),
      .seq_end        (ctx_f3[C_END+:32]),
      .ack_no         (ctx_f3[C_ACKNO+:32]),
      .scale_two_ahead(scale_two_ahead),
      .scale_one_ahead(scale_one_ahead),
      .cand           (cand_f3),
      .cand_entry     (cand_entry_f3),
      .wins           (wins_f3),
      .wins_min1      (wins_min1_f3),
      .end_limit      (end_limit_f3),
      .ack_limit      (ack_limit_f3)
  );

  reg [IMG_W-1:0] images_f4;
  reg [SLOTS-1:0] key_equal_f4;
  reg [SLOTS-1:0] live_f4;
  reg [SLOTS-1:0] live_ahead_f4;
  reg [SLOTS-1:0] cand_f4;
  reg [ FE_W-1:0] cand_entry_f4;
  reg [ 3*32-1:0] wins_f4;
  reg [ 3*32-1:0] wins_min1_f4;
  reg [ 3*32-1:0] end_limit_f4;
  reg [ 3*32-1:0] ack_limit_f4;

  always @(posedge aclk) begin
    images_f4     <= images_f3_fwd;
    key_equal_f4  <= key_equal_f3_fix;
    live_f4       <= live_f3_fix;
    live_ahead_f4 <= live_ahead_f3_fix;
    cand_f4       <= cand_f3;
    cand_entry_f4 <= cand_entry_f3;
    wins_f4       <= wins_f3;
    wins_min1_f4  <= wins_min1_f3;
    end_limit_f4  <= end_limit_f3;
    ack_limit_f4  <= ack_limit_f3;
  end

  // Take the write two ahead and precompute every check
  reg  [IMG_W-1:0] images_f4_fwd;
  wire [SLOTS-1:0] key_equal_f4_fix;
  wire [SLOTS-1:0] live_f4_fix;
  wire [SLOTS-1:0] live_ahead_f4_fix;
  wire [      3:0] same_bucket_f4;
  wire             two_ahead_wrote;
  wire             two_ahead_scale;
  wire             two_ahead_scanned;
  reg  [ FE_W-1:0] cand_entry_f4_fix;
  reg  [      2:0] scanned_bits;
  reg  [      3:0] cand_table_f4;

  assign same_bucket_f4 = wb_wen & rel_f4[R_IDX2+:4];

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      if (same_bucket_f4[table_index]) begin
        images_f4_fwd[table_index*BK_W+:BK_W] = wb_image[table_index*BK_W+:BK_W];
      end else begin
        images_f4_fwd[table_index*BK_W+:BK_W] = images_f4[table_index*BK_W+:BK_W];
      end
    end
  end

  ard_ftab_fix #(
      .WAYS(WAYS)
  ) u_fix_f4 (
      .key_equal_in  (key_equal_f4),
      .live_in       (live_f4),
      .live_ahead_in (live_ahead_f4),
      .same_bucket   (same_bucket_f4),
      .wr_way        (wb_way),
      .wr_scan       (wb_scan),
      .wr_new_key    (wb_new_key),
      .wr_live_at    (wb_live_at),
      .wr_rule       (wb_entry[`ARD_FE_RULE_LSB+:RULE_W]),
      .wr_fmark      (wb_entry[`ARD_FE_FMARK_LSB]),
      .wr_valid      (wb_valid),
      .key_same      (rel_f4[R_CEQ2]),
      .late          (rel_f4[R_LATE2]),
      .late_ahead    (rel_f4[R_LATE2] && !rel_f4[R_LATE1]),
      .frule         (ctx_f4[C_FRULE+:RULE_W]),
      .fmark         (ctx_f4[C_FMARK]),
      .key_equal_out (key_equal_f4_fix),
      .live_out      (live_f4_fix),
      .live_ahead_out(live_ahead_f4_fix)
  );

  // Candidate entry as the write two ahead left it
  assign two_ahead_wrote = rel_f4[R_CEQ2] && (wb_updated || wb_created || wb_host);
  assign two_ahead_scale = rel_f4[R_CEQ2] && (wb_created || wb_host ||
      (wb_updated && wb_wr_scale[ctx_f4[C_DIR]]));
  assign two_ahead_scanned = wb_scan && |(same_bucket_f4 & cand_table_f4);

  always @* begin
    scanned_bits = 3'd0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (cand_f4[slot]) begin
        scanned_bits = scanned_bits | {
          wb_image[slot*FE_W+`ARD_FE_GEN_LSB+:`ARD_GEN_W], wb_image[slot*FE_W+`ARD_FE_FMARK_LSB]
        };
      end
    end
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      cand_table_f4[table_index] = |cand_f4[table_index*WAYS+:WAYS];
    end
    cand_entry_f4_fix = cand_entry_f4;
    if (two_ahead_wrote) begin
      cand_entry_f4_fix = wb_entry;
    end else if (two_ahead_scanned) begin
      cand_entry_f4_fix[`ARD_FE_GEN_LSB+:`ARD_GEN_W] = scanned_bits[2:1];
      cand_entry_f4_fix[`ARD_FE_FMARK_LSB] = scanned_bits[0];
    end
  end

  // Own values for the stored scale and for the scale one ahead
  wire [2*32-1:0] wins_f4_sel;
  wire [2*32-1:0] wins_min1_f4_sel;
  wire [2*32-1:0] end_limit_f4_sel;
  wire [2*32-1:0] ack_limit_f4_sel;

  assign wins_f4_sel = {wins_f4[64+:32], two_ahead_scale ? wins_f4[32+:32] : wins_f4[0+:32]};
  assign wins_min1_f4_sel = {
    wins_min1_f4[64+:32], two_ahead_scale ? wins_min1_f4[32+:32] : wins_min1_f4[0+:32]
  };
  assign end_limit_f4_sel = {
    end_limit_f4[64+:32], two_ahead_scale ? end_limit_f4[32+:32] : end_limit_f4[0+:32]
  };
  assign ack_limit_f4_sel = {
    ack_limit_f4[64+:32], two_ahead_scale ? ack_limit_f4[32+:32] : ack_limit_f4[0+:32]
  };

  // Values the operation one ahead may write, with its scale settled by the write before it
  reg  [2*32-1:0] wins_u;
  reg  [2*32-1:0] wins_min1_u;
  reg  [2*32-1:0] end_limit_u;
  reg  [2*32-1:0] ack_limit_u;
  wire            one_ahead_scale;
  wire [    31:0] one_ahead_wins_min1;
  wire [    31:0] one_ahead_end_limit;
  wire [    31:0] one_ahead_ack_limit;

  assign one_ahead_scale = rel_u[R_CEQ1] && (wb_created || wb_host ||
      (wb_updated && wb_wr_scale[ctx_u[C_DIR]]));
  assign one_ahead_wins_min1 = one_ahead_scale ? wins_min1_u[32+:32] : wins_min1_u[0+:32];
  assign one_ahead_end_limit = one_ahead_scale ? end_limit_u[32+:32] : end_limit_u[0+:32];
  assign one_ahead_ack_limit = one_ahead_scale ? ack_limit_u[32+:32] : ack_limit_u[0+:32];

  // Window and age checks on the records of this side and the other
  // verilator lint_off UNUSEDSIGNAL
  wire [`ARD_WR_W-1:0] rec_0_f4;
  wire [`ARD_WR_W-1:0] rec_1_f4;
  // verilator lint_on UNUSEDSIGNAL
  wire [         31:0] end_s_f4;
  wire [         31:0] maxend_s_f4;
  wire [         31:0] maxwin_s_f4;
  wire [         31:0] end_r_f4;
  wire [         31:0] maxend_r_f4;
  wire [         31:0] maxwin_r_f4;
  wire [         31:0] finend_r_f4;

  assign rec_0_f4 = cand_entry_f4_fix[`ARD_FE_WR0_LSB+:`ARD_WR_W];
  assign rec_1_f4 = cand_entry_f4_fix[`ARD_FE_WR1_LSB+:`ARD_WR_W];
  assign end_s_f4 = ctx_f4[C_DIR] ? rec_1_f4[`ARD_WR_END_LSB+:32] : rec_0_f4[`ARD_WR_END_LSB+:32];
  assign maxend_s_f4 = ctx_f4[C_DIR] ? rec_1_f4[`ARD_WR_MAXEND_LSB+:32] :
      rec_0_f4[`ARD_WR_MAXEND_LSB+:32];
  assign maxwin_s_f4 = ctx_f4[C_DIR] ? rec_1_f4[`ARD_WR_MAXWIN_LSB+:32] :
      rec_0_f4[`ARD_WR_MAXWIN_LSB+:32];
  assign end_r_f4 = ctx_f4[C_DIR] ? rec_0_f4[`ARD_WR_END_LSB+:32] : rec_1_f4[`ARD_WR_END_LSB+:32];
  assign maxend_r_f4 = ctx_f4[C_DIR] ? rec_0_f4[`ARD_WR_MAXEND_LSB+:32] :
      rec_1_f4[`ARD_WR_MAXEND_LSB+:32];
  assign maxwin_r_f4 = ctx_f4[C_DIR] ? rec_0_f4[`ARD_WR_MAXWIN_LSB+:32] :
      rec_1_f4[`ARD_WR_MAXWIN_LSB+:32];
  assign finend_r_f4 = ctx_f4[C_DIR] ? rec_0_f4[`ARD_WR_FINEND_LSB+:32] :
      rec_1_f4[`ARD_WR_FINEND_LSB+:32];

  wire [     1:0] check_1_f4;
  wire [     3:0] check_2_f4;
  wire [     1:0] check_3_f4;
  wire [     3:0] check_4_f4;
  wire [     3:0] win_grows_f4;
  wire [     1:0] end_grows_f4;
  wire [     3:0] maxend_grows_f4;
  wire [     1:0] fin_acked_f4;
  wire [     1:0] ack_is_s_end_f4;
  wire [     1:0] ack_is_r_end_f4;
  wire [2*NT-1:0] live_reg_f4;
  wire [     1:0] live_tmo_f4;
  wire            tmo_ge1_f4;
  wire            tmo_ge2_f4;

  ard_ftab_cmp u_cmp (
      .stored_end_s    (end_s_f4),
      .stored_maxend_s (maxend_s_f4),
      .stored_maxwin_s (maxwin_s_f4),
      .stored_end_r    (end_r_f4),
      .stored_maxend_r (maxend_r_f4),
      .stored_maxwin_r (maxwin_r_f4),
      .stored_finend_r (finend_r_f4),
      .stored_seen     (cand_entry_f4_fix[`ARD_FE_SEEN_LSB+:32]),
      .stored_tmo      (cand_entry_f4_fix[`ARD_FE_TMO_LSB+:32]),
      .seq_no          (ctx_f4[C_SEQ+:32]),
      .ack_no          (ctx_f4[C_ACKNO+:32]),
      .seq_end         (ctx_f4[C_END+:32]),
      .wins_stored     (wins_f4_sel[0+:32]),
      .wins_ahead      (wins_f4_sel[32+:32]),
      .ack_limit_stored(ack_limit_f4_sel[0+:32]),
      .ack_limit_ahead (ack_limit_f4_sel[32+:32]),
      .ahead_same_side (rel_f4[R_SIDE1]),
      .ahead_host      (ctx_u[C_INS]),
      .ahead_end       (ctx_u[C_END+:32]),
      .ahead_wins_min1 (one_ahead_wins_min1),
      .ahead_end_limit (one_ahead_end_limit),
      .ahead_ack_limit (one_ahead_ack_limit),
      .now             (ctx_f4[C_NOW+:32]),
      .timeouts        (timeouts_reg),
      .check_1         (check_1_f4),
      .check_2         (check_2_f4),
      .check_3         (check_3_f4),
      .check_4         (check_4_f4),
      .win_grows       (win_grows_f4),
      .end_grows       (end_grows_f4),
      .maxend_grows    (maxend_grows_f4),
      .fin_acked       (fin_acked_f4),
      .ack_is_s_end    (ack_is_s_end_f4),
      .ack_is_r_end    (ack_is_r_end_f4),
      .live_reg        (live_reg_f4),
      .live_tmo        (live_tmo_f4),
      .tmo_ge1         (tmo_ge1_f4),
      .tmo_ge2         (tmo_ge2_f4)
  );

  // Live counts of each table and the neighbours the write ahead may need
  reg [4*CNT_W-1:0] count_f4;
  reg [4*CNT_W-1:0] count_up_f4;
  reg [4*CNT_W-1:0] count_down_f4;
  reg [CNT_W-1:0] table_count;

  integer way;

  always @* begin
    for (table_index = 0; table_index < 4; table_index = table_index + 1) begin
      table_count = {CNT_W{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        table_count = table_count + {{(CNT_W - 1) {1'b0}}, live_f4_fix[table_index*WAYS+way]};
      end
      count_f4[table_index*CNT_W+:CNT_W] = table_count;
      count_up_f4[table_index*CNT_W+:CNT_W] = table_count + {{(CNT_W - 1) {1'b0}}, 1'b1};
      count_down_f4[table_index*CNT_W+:CNT_W] = table_count - {{(CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Generation the scanner one ahead would leave on the candidate
  wire [`ARD_GEN_W-1:0] ahead_gen;
  wire [`ARD_GEN_W-1:0] cand_gen_scanned_f4;

  assign ahead_gen = ctx_u[C_GEN+:`ARD_GEN_W];
  assign cand_gen_scanned_f4 = cand_entry_f4_fix[`ARD_FE_GEN_LSB+:`ARD_GEN_W] != ahead_gen ?
      ahead_gen - {{(`ARD_GEN_W - 1) {1'b0}}, 1'b1} :
      cand_entry_f4_fix[`ARD_FE_GEN_LSB+:`ARD_GEN_W];

  // Update stage inputs
  reg [     IMG_W-1:0] images_u;
  reg [     SLOTS-1:0] key_equal_u;
  reg [     SLOTS-1:0] live_u;
  reg [     SLOTS-1:0] cand_u;
  reg [      FE_W-1:0] cand_entry_u;
  reg [`ARD_GEN_W-1:0] cand_gen_scanned_u;
  reg                  ahead_fmark_u;
  reg [   4*CNT_W-1:0] count_u;
  reg [   4*CNT_W-1:0] count_up_u;
  reg [   4*CNT_W-1:0] count_down_u;
  reg [           1:0] check_1_u;
  reg [           3:0] check_2_u;
  reg [           1:0] check_3_u;
  reg [           3:0] check_4_u;
  reg [           3:0] win_grows_u;
  reg [           1:0] end_grows_u;
  reg [           3:0] maxend_grows_u;
  reg [           1:0] fin_acked_u;
  reg [           1:0] ack_is_s_end_u;
  reg [           1:0] ack_is_r_end_u;
  reg [      2*NT-1:0] live_reg_u;
  reg [           1:0] live_tmo_u;
  reg                  tmo_ge1_u;
  reg                  tmo_ge2_u;

  always @(posedge aclk) begin
    images_u           <= images_f4_fwd;
    key_equal_u        <= key_equal_f4_fix;
    live_u             <= live_f4_fix;
    cand_u             <= key_equal_f4_fix & live_ahead_f4_fix;
    cand_entry_u       <= cand_entry_f4_fix;
    cand_gen_scanned_u <= cand_gen_scanned_f4;
    ahead_fmark_u      <= ctx_u[C_FMARK];
    count_u            <= count_f4;
    count_up_u         <= count_up_f4;
    count_down_u       <= count_down_f4;
    check_1_u          <= check_1_f4;
    check_2_u          <= check_2_f4;
    check_3_u          <= check_3_f4;
    check_4_u          <= check_4_f4;
    win_grows_u        <= win_grows_f4;
    end_grows_u        <= end_grows_f4;
    maxend_grows_u     <= maxend_grows_f4;
    fin_acked_u        <= fin_acked_f4;
    ack_is_s_end_u     <= ack_is_s_end_f4;
    ack_is_r_end_u     <= ack_is_r_end_f4;
    live_reg_u         <= live_reg_f4;
    live_tmo_u         <= live_tmo_f4;
    tmo_ge1_u          <= tmo_ge1_f4;
    tmo_ge2_u          <= tmo_ge2_f4;
    wins_u             <= wins_f4_sel;
    wins_min1_u        <= wins_min1_f4_sel;
    end_limit_u        <= end_limit_f4_sel;
    ack_limit_u        <= ack_limit_f4_sel;
  end

  // Update loop. The write one ahead comes straight from the write-back registers, and every
  // compare against it was made ahead of the loop, so the loop only selects.
  wire [           3:0] upd_wen;
  wire [     IMG_W-1:0] upd_base;
  wire [     SLOTS-1:0] upd_way;
  wire [     SLOTS-1:0] upd_scan_live;
  wire                  upd_scan;
  wire                  upd_new_key;
  wire [      FE_W-1:0] upd_entry;
  wire                  upd_updated;
  wire                  upd_created;
  wire                  upd_host;
  wire [           1:0] upd_wr_end;
  wire [           1:0] upd_wr_maxend;
  wire [           1:0] upd_wr_maxwin;
  wire [           1:0] upd_wr_scale;
  wire [           1:0] upd_wr_finend;
  wire [           1:0] upd_live_at;
  wire                  upd_seen_fresh;
  wire                  upd_tmo_set;
  wire [ `ARD_ST_W-1:0] upd_tmo_state;
  wire                  upd_tmo_ge1;
  wire                  upd_tmo_ge2;
  wire                  upd_vd_fwd;
  wire [`ARD_RSN_W-1:0] upd_vd_reason;
  wire [ `ARD_ST_W-1:0] upd_vd_state;
  wire [ `ARD_CS_W-1:0] upd_host_status;
  wire                  upd_host_hit;
  wire [ `ARD_ST_W-1:0] upd_hit_state;
  wire [          31:0] upd_hit_seen;
  wire [    RULE_W-1:0] upd_hit_rule;
  wire [          31:0] upd_hit_tmo;
  wire [     SLOTS+4:0] upd_stats;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  wire [     SLOTS-1:0] view_key_equal;
  wire [     SLOTS-1:0] view_live;
  // verilator lint_on UNUSEDSIGNAL

  ard_ftab_upd #(
      .WAYS (WAYS),
      .CNT_W(CNT_W)
  ) u_upd (
      .op_pkt          (ctx_u[C_PKT]),
      .op_insert       (ctx_u[C_INS]),
      .op_query        (ctx_u[C_QRY]),
      .op_delete       (ctx_u[C_DEL]),
      .op_scan         (ctx_u[C_SCAN]),
      .op_access       (ctx_u[C_ACC]),
      .exc_set         (ctx_u[C_EXC]),
      .exc_fwd_bit     (ctx_u[C_EXCFWD]),
      .policy_ok       (ctx_u[C_POLOK]),
      .nopolicy_fwd    (nopolicy_fwd),
      .collision_fwd   (collision_fwd),
      .stateless       (ctx_u[C_STATELESS]),
      .match           (ctx_u[C_MATCH]),
      .action          (ctx_u[C_ACT+:`ARD_ACT_W]),
      .rule            (ctx_u[C_RULE+:RULE_W]),
      .can_create      (ctx_u[C_CREATE]),
      .bad_cmd         (ctx_u[C_BAD]),
      .is_tcp          (ctx_u[C_TCP]),
      .is_udp          (ctx_u[C_UDP]),
      .is_icmp         (ctx_u[C_ICMP]),
      .syn             (ctx_u[C_SYN]),
      .ack             (ctx_u[C_ACK]),
      .rst             (ctx_u[C_RST]),
      .fin             (ctx_u[C_FIN]),
      .side            (ctx_u[C_DIR]),
      .own_scale       (ctx_u[C_SC+:4]),
      .seq_end         (ctx_u[C_END+:32]),
      .now             (ctx_u[C_NOW+:32]),
      .fmark           (ctx_u[C_FMARK]),
      .frule           (ctx_u[C_FRULE+:RULE_W]),
      .gen             (ctx_u[C_GEN+:`ARD_GEN_W]),
      .host_state_arg  (ctx_u[C_HSTATE+:`ARD_ST_W]),
      .host_tmo_arg    (ctx_u[C_HTMO+:32]),
      .host_rule_arg   (ctx_u[C_HRULE+:RULE_W]),
      .host_tmo_ge1    (ctx_u[C_HTGE1]),
      .canon           (canon_u),
      .images          (images_u),
      .key_equal       (key_equal_u),
      .live            (live_u),
      .cand            (cand_u),
      .cand_entry      (cand_entry_u),
      .cand_gen_scanned(cand_gen_scanned_u),
      .ahead_fmark     (ahead_fmark_u),
      .count           (count_u),
      .count_up        (count_up_u),
      .count_down      (count_down_u),
      .check_1         (check_1_u),
      .check_2         (check_2_u),
      .check_3         (check_3_u),
      .check_4         (check_4_u),
      .win_grows       (win_grows_u),
      .end_grows       (end_grows_u),
      .maxend_grows    (maxend_grows_u),
      .fin_acked       (fin_acked_u),
      .ack_is_s_end    (ack_is_s_end_u),
      .ack_is_r_end    (ack_is_r_end_u),
      .live_reg        (live_reg_u),
      .live_tmo        (live_tmo_u),
      .cand_tmo_ge1    (tmo_ge1_u),
      .cand_tmo_ge2    (tmo_ge2_u),
      .wins            (wins_u),
      .wins_min1       (wins_min1_u),
      .end_limit       (end_limit_u),
      .ack_limit       (ack_limit_u),
      .key_same        (rel_u[R_CEQ1]),
      .same_index      (rel_u[R_IDX1+:4]),
      .late            (rel_u[R_LATE1]),
      .timeouts        (timeouts_reg),
      .timeouts_ge1    (timeouts_ge1_reg),
      .timeouts_ge2    (timeouts_ge2_reg),
      .ahead_wen       (wb_wen),
      .ahead_image     (wb_image),
      .ahead_way       (wb_way),
      .ahead_scan      (wb_scan),
      .ahead_new_key   (wb_new_key),
      .ahead_entry     (wb_entry),
      .ahead_updated   (wb_updated),
      .ahead_created   (wb_created),
      .ahead_host      (wb_host),
      .ahead_wr_end    (wb_wr_end),
      .ahead_wr_maxend (wb_wr_maxend),
      .ahead_wr_maxwin (wb_wr_maxwin),
      .ahead_wr_scale  (wb_wr_scale),
      .ahead_wr_finend (wb_wr_finend),
      .ahead_live_at   (wb_live_at),
      .ahead_seen_fresh(wb_seen_fresh),
      .ahead_tmo_set   (wb_tmo_set),
      .ahead_tmo_state (wb_tmo_state),
      .ahead_tmo_ge1   (wb_tmo_ge1),
      .ahead_tmo_ge2   (wb_tmo_ge2),
      .wr_wen          (upd_wen),
      .wr_base         (upd_base),
      .wr_way          (upd_way),
      .wr_scan_live    (upd_scan_live),
      .wr_scan         (upd_scan),
      .wr_new_key      (upd_new_key),
      .wr_entry        (upd_entry),
      .wr_updated      (upd_updated),
      .wr_created      (upd_created),
      .wr_host         (upd_host),
      .wr_end          (upd_wr_end),
      .wr_maxend       (upd_wr_maxend),
      .wr_maxwin       (upd_wr_maxwin),
      .wr_scale        (upd_wr_scale),
      .wr_finend       (upd_wr_finend),
      .wr_live_at      (upd_live_at),
      .wr_seen_fresh   (upd_seen_fresh),
      .wr_tmo_set      (upd_tmo_set),
      .wr_tmo_state    (upd_tmo_state),
      .wr_tmo_ge1      (upd_tmo_ge1),
      .wr_tmo_ge2      (upd_tmo_ge2),
      .vd_fwd          (upd_vd_fwd),
      .vd_reason       (upd_vd_reason),
      .vd_state        (upd_vd_state),
      .host_status     (upd_host_status),
      .host_hit        (upd_host_hit),
      .hit_state       (upd_hit_state),
      .hit_seen        (upd_hit_seen),
      .hit_rule        (upd_hit_rule),
      .hit_tmo         (upd_hit_tmo),
      .stats           (upd_stats),
      .view_key_equal  (view_key_equal),
      .view_live       (view_live)
  );

  // Write-back registers
  always @(posedge aclk) begin
    wb_index      <= index_u;
    wb_base       <= upd_base;
    wb_scan_live  <= upd_scan_live;
    wb_scan_fmark <= ctx_u[C_FMARK];
    wb_scan_gen   <= ctx_u[C_GEN+:`ARD_GEN_W];
    wb_new_key    <= upd_new_key;
    wb_entry      <= upd_entry;
    wb_wr_end     <= upd_wr_end;
    wb_wr_maxend  <= upd_wr_maxend;
    wb_wr_maxwin  <= upd_wr_maxwin;
    wb_wr_scale   <= upd_wr_scale;
    wb_wr_finend  <= upd_wr_finend;
    wb_live_at    <= upd_live_at;
    wb_seen_fresh <= upd_seen_fresh;
    wb_tmo_set    <= upd_tmo_set;
    wb_tmo_state  <= upd_tmo_state;
    wb_tmo_ge1    <= upd_tmo_ge1;
    wb_tmo_ge2    <= upd_tmo_ge2;
    wb2_image     <= wb_image;
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      wb_wen     <= 4'd0;
      wb_way     <= {SLOTS{1'b0}};
      wb_scan    <= 1'b0;
      wb_updated <= 1'b0;
      wb_created <= 1'b0;
      wb_host    <= 1'b0;
      wb2_wen    <= 4'd0;
    end else begin
      wb_wen     <= upd_wen;
      wb_way     <= upd_way;
      wb_scan    <= upd_scan;
      wb_updated <= upd_updated;
      wb_created <= upd_created;
      wb_host    <= upd_host;
      wb2_wen    <= wb_wen;
    end
  end

  // Verdicts, host results and statistics, padded to the fixed latency
  wire [RULE_W-1:0] vd_rule;

  assign vd_rule = (upd_vd_reason == `ARD_RSN_EXCEPTION || upd_vd_reason == `ARD_RSN_NO_POLICY) ?
      `ARD_RULE_NONE : ctx_u[C_RULE+:RULE_W];

  ard_ftab_out #(
      .WAYS(WAYS)
  ) u_out (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .op_pkt      (ctx_u[C_PKT]),
      .op_host     (ctx_u[C_INS] || ctx_u[C_QRY] || ctx_u[C_DEL]),
      .port        (ctx_u[C_PORT]),
      .pseq        (ctx_u[C_PSEQ+:`ARD_SEQ_W]),
      .verdict     ({upd_vd_state, vd_rule, upd_vd_reason, upd_vd_fwd}),
      .host_status (upd_host_status),
      .host_hit    (upd_host_hit),
      .hit_state   (upd_hit_state),
      .hit_seen    (upd_hit_seen),
      .hit_rule    (upd_hit_rule),
      .hit_tmo     (upd_hit_tmo),
      .now         (ctx_u[C_NOW+:32]),
      .stats       (upd_stats),
      .vd_valid    (vd_valid),
      .vd_port     (vd_port),
      .vd_seq      (vd_seq),
      .vd_data     (vd_data),
      .hres_valid  (hres_valid),
      .hres_status (hres_status),
      .hres_state  (hres_state),
      .hres_age    (hres_age),
      .hres_rule   (hres_rule),
      .hres_timeout(hres_timeout),
      .stat_inc    (stat_inc)
  );

endmodule
