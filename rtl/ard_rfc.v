// Recursive flow classification

`include "ard_defs.vh"

module ard_rfc #(
    parameter PORT_DEPTH  = `ARD_PH0_PORT_DEPTH,
    parameter PROTO_DEPTH = `ARD_PH0_PROTO_DEPTH,
    parameter T1_DEPTH    = `ARD_T1_DEPTH,
    parameter T2_DEPTH    = `ARD_T2_DEPTH,
    parameter T3_DEPTH    = `ARD_T3_DEPTH
) (
    input wire aclk,
    input wire aresetn,

    input wire op_valid,
    // The unit reads the kind, the epoch and the port, protocol and flag fields
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`ARD_OPB_W-1:0] op_data,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                    lbl_valid,
    input wire [`ARD_LABEL_W-1:0] src_label,
    input wire                    src_uncovered,
    input wire [`ARD_LABEL_W-1:0] dst_label,
    input wire                    dst_uncovered,

    input  wire                       tbl_req,
    input  wire                       tbl_we,
    input  wire                       tbl_bank,
    input  wire [     `ARD_TBL_W-1:0] tbl_id,
    input  wire [`ARD_TBL_ADDR_W-1:0] tbl_addr,
    input  wire [    `ARD_EQID_W-1:0] tbl_wdata,
    output wire                       tbl_ack,
    output wire [`ARD_TBL_DATA_W-1:0] tbl_rdata,

    output reg                       rfc_valid,
    output reg                       rfc_match,
    output reg [     `ARD_ACT_W-1:0] rfc_action,
    output reg [`ARD_RFC_RULE_W-1:0] rfc_rule
);

  localparam EQID_W = `ARD_EQID_W;
  localparam PORT_ADDR_W = $clog2(PORT_DEPTH);
  localparam PROTO_ADDR_W = $clog2(PROTO_DEPTH);
  localparam T1_ADDR_W = $clog2(T1_DEPTH);
  localparam T2_ADDR_W = $clog2(T2_DEPTH);
  localparam T3_ADDR_W = $clog2(T3_DEPTH);
  localparam PROTO_INDEX_W = 12;
  localparam T2_INDEX_W = 17;
  localparam RULE_W = `ARD_RFC_RULE_W;
  localparam FLAG_CLASS_W = 3;

  // Pipeline stages, counted in cycles after the slot cycle
  localparam PH0_STAGE = 1;
  localparam T1_STAGE = 7;
  localparam T1_CLASS_STAGE = 9;
  localparam LABEL_STAGE = 14;
  localparam T2_STAGE = 16;
  localparam T3_MUL_STAGE = 18;
  localparam T3_STAGE = 20;
  localparam LAST_STAGE = `ARD_RFC_LAT - 1;

  // Tables in host id order
  localparam TABLES = 6;
  localparam TBL_SPORT = 0;
  localparam TBL_DPORT = 1;
  localparam TBL_PROTO = 2;
  localparam TBL_T1 = 3;
  localparam TBL_T2 = 4;
  localparam TBL_T3 = 5;
  localparam TBL_BANKREG = 6;
  localparam TBL_SEL_W = 3;
  localparam TABLE_SLOTS = 1 << TBL_SEL_W;
  localparam [`ARD_TBL_W-1:0] FIRST_ID = `ARD_T_PH0_SPORT;

  // Address limits at the width of the table port
  localparam [`ARD_TBL_ADDR_W:0] PORT_LIMIT = PORT_DEPTH[`ARD_TBL_ADDR_W:0];
  localparam [`ARD_TBL_ADDR_W:0] PROTO_LIMIT = PROTO_DEPTH[`ARD_TBL_ADDR_W:0];
  localparam [`ARD_TBL_ADDR_W:0] T1_LIMIT = T1_DEPTH[`ARD_TBL_ADDR_W:0];
  localparam [`ARD_TBL_ADDR_W:0] T2_LIMIT = T2_DEPTH[`ARD_TBL_ADDR_W:0];
  localparam [`ARD_TBL_ADDR_W:0] T3_LIMIT = T3_DEPTH[`ARD_TBL_ADDR_W:0];

  // Per-bank count registers
  localparam COUNTS = 4;
  localparam COUNT_SEL_W = 3;

  // Host port states
  localparam [1:0] HOST_IDLE = 2'd0;
  localparam [1:0] HOST_WAIT = 2'd1;
  localparam [1:0] HOST_ACK = 2'd2;

  // The unit reads the ports, protocol, fragment bit and three TCP flags
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ARD_KEY_W-1:0] key;
  wire [7:0] flags;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] proto;
  wire fragment;
  wire op_packet;
  wire [FLAG_CLASS_W-1:0] flag_class;
  wire [PROTO_INDEX_W-1:0] proto_index;

  reg [LAST_STAGE:1] valid_reg;
  reg [LAST_STAGE:1] bank_reg;
  reg [EQID_W-1:0] count_reg[0:2*COUNTS-1];

  reg [EQID_W-1:0] sport_index_reg;
  reg [EQID_W-1:0] dport_index_reg;
  reg [PROTO_INDEX_W-1:0] proto_index_reg;

  reg [EQID_W-1:0] sport_id_reg;
  reg [EQID_W-1:0] dport_id_reg[3:4];
  reg [EQID_W-1:0] proto_id_reg[3:6];
  reg [EQID_W-1:0] cnt_dport_reg;
  reg [EQID_W-1:0] cnt_proto_reg[4:5];
  reg [EQID_W-1:0] port_product_reg;
  reg [EQID_W-1:0] port_sum_reg;
  reg [EQID_W-1:0] t1_product_reg;
  reg [EQID_W-1:0] t1_index_reg;
  reg [EQID_W-1:0] t1_class_reg[T1_CLASS_STAGE:T3_MUL_STAGE];

  reg [EQID_W-1:0] cnt_dlabel_reg;
  reg [T2_INDEX_W-1:0] label_product_reg;
  reg [`ARD_LABEL_W-1:0] dst_label_reg;
  reg [T2_INDEX_W-1:0] t2_index_reg;
  reg [LAST_STAGE:LABEL_STAGE+1] uncovered_reg;

  reg [EQID_W-1:0] t2_class_reg[T3_MUL_STAGE:T3_MUL_STAGE+1];
  reg [EQID_W-1:0] cnt_t2_reg;
  reg [EQID_W-1:0] t3_product_reg;
  reg [EQID_W-1:0] t3_index_reg;

  // Index bits above the depth of a reduced table are not read
  wire unused_index_bits = &{
    1'b0,
    sport_index_reg,
    dport_index_reg,
    proto_index_reg,
    t1_index_reg,
    t2_index_reg,
    t3_index_reg
  };

  // Host-side views span every table select, the count registers included
  wire [EQID_W-1:0] table_packet_data[0:TABLES-1];
  wire [EQID_W-1:0] table_host_data[0:TABLE_SLOTS-1];
  wire [1:0] table_busy[0:TABLE_SLOTS-1];
  wire [TABLES-1:0] table_host_en;
  // Bit 12 of a T3 word is reserved
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EQID_W-1:0] t3_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire t3_match;

  reg [1:0] host_state_reg;
  reg [1:0] host_state_next;
  reg [TBL_SEL_W-1:0] host_table_reg;
  reg [COUNT_SEL_W-1:0] host_count_sel_reg;
  reg host_read_reg;
  reg [EQID_W-1:0] host_rdata_reg;

  wire host_own;
  wire [TBL_SEL_W-1:0] host_table;
  reg host_in_range;
  wire host_conflict;
  wire host_grant;
  wire host_access;
  wire [EQID_W-1:0] host_value;
  wire [COUNT_SEL_W-1:0] host_count_sel;

  // The label unit's valid equals this unit's own stage valid, and the
  // bound checker compares the two.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_label_valid = lbl_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign key = `ARD_OPB_KEY(op_data);
  assign op_packet = op_valid && `ARD_OPB_KIND(op_data) == `ARD_OP_PKT;

  // Phase-0 protocol index
  assign flags = `ARD_KEY_FLAGS(key);
  assign proto = `ARD_KEY_PROTO(key);
  assign fragment = `ARD_KEY_FRAG(key);
  assign flag_class = proto == `ARD_PROTO_TCP && !fragment ?
      {flags[`ARD_TCP_RST], flags[`ARD_TCP_ACK], flags[`ARD_TCP_SYN]} : {FLAG_CLASS_W{1'b0}};
  assign proto_index = {fragment, proto, flag_class};

  // Stage valid and bank
  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_reg <= {LAST_STAGE{1'b0}};
      bank_reg  <= {LAST_STAGE{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LAST_STAGE-1:1], op_packet};
      bank_reg  <= {bank_reg[LAST_STAGE-1:1], `ARD_OPB_EPOCH(op_data)};
    end
  end

  // Phase-0 indices
  always @(posedge aclk) begin
    sport_index_reg <= `ARD_KEY_SPORT(key);
    dport_index_reg <= `ARD_KEY_DPORT(key);
    proto_index_reg <= proto_index;
  end

  ard_rfc_table #(
      .WIDTH (EQID_W),
      .DEPTH (PORT_DEPTH),
      .ADDR_W(PORT_ADDR_W)
  ) u_sport (
      .clk         (aclk),
      .packet_valid(valid_reg[PH0_STAGE]),
      .packet_bank (bank_reg[PH0_STAGE]),
      .packet_addr (sport_index_reg[PORT_ADDR_W-1:0]),
      .packet_data (table_packet_data[TBL_SPORT]),
      .host_en     (table_host_en[TBL_SPORT]),
      .host_we     (tbl_we),
      .host_bank   (tbl_bank),
      .host_addr   (tbl_addr[PORT_ADDR_W-1:0]),
      .host_wdata  (host_value),
      .host_data   (table_host_data[TBL_SPORT]),
      .busy        (table_busy[TBL_SPORT])
  );

  ard_rfc_table #(
      .WIDTH (EQID_W),
      .DEPTH (PORT_DEPTH),
      .ADDR_W(PORT_ADDR_W)
  ) u_dport (
      .clk         (aclk),
      .packet_valid(valid_reg[PH0_STAGE]),
      .packet_bank (bank_reg[PH0_STAGE]),
      .packet_addr (dport_index_reg[PORT_ADDR_W-1:0]),
      .packet_data (table_packet_data[TBL_DPORT]),
      .host_en     (table_host_en[TBL_DPORT]),
      .host_we     (tbl_we),
      .host_bank   (tbl_bank),
      .host_addr   (tbl_addr[PORT_ADDR_W-1:0]),
      .host_wdata  (host_value),
      .host_data   (table_host_data[TBL_DPORT]),
      .busy        (table_busy[TBL_DPORT])
  );

  ard_rfc_table #(
      .WIDTH (EQID_W),
      .DEPTH (PROTO_DEPTH),
      .ADDR_W(PROTO_ADDR_W)
  ) u_proto (
      .clk         (aclk),
      .packet_valid(valid_reg[PH0_STAGE]),
      .packet_bank (bank_reg[PH0_STAGE]),
      .packet_addr (proto_index_reg[PROTO_ADDR_W-1:0]),
      .packet_data (table_packet_data[TBL_PROTO]),
      .host_en     (table_host_en[TBL_PROTO]),
      .host_we     (tbl_we),
      .host_bank   (tbl_bank),
      .host_addr   (tbl_addr[PROTO_ADDR_W-1:0]),
      .host_wdata  (host_value),
      .host_data   (table_host_data[TBL_PROTO]),
      .busy        (table_busy[TBL_PROTO])
  );

  // Phase 1: (sport_id * count_dport + dport_id) * count_proto + proto_id
  always @(posedge aclk) begin
    sport_id_reg     <= table_packet_data[TBL_SPORT];
    dport_id_reg[3]  <= table_packet_data[TBL_DPORT];
    proto_id_reg[3]  <= table_packet_data[TBL_PROTO];
    cnt_dport_reg    <= count_reg[{bank_reg[2], `ARD_BR_CNT_DPORT}];

    port_product_reg <= sport_id_reg * cnt_dport_reg;
    dport_id_reg[4]  <= dport_id_reg[3];
    proto_id_reg[4]  <= proto_id_reg[3];
    cnt_proto_reg[4] <= count_reg[{bank_reg[3], `ARD_BR_CNT_PROTO}];

    port_sum_reg     <= port_product_reg + dport_id_reg[4];
    proto_id_reg[5]  <= proto_id_reg[4];
    cnt_proto_reg[5] <= cnt_proto_reg[4];

    t1_product_reg   <= port_sum_reg * cnt_proto_reg[5];
    proto_id_reg[6]  <= proto_id_reg[5];

    t1_index_reg     <= t1_product_reg + proto_id_reg[6];
  end

  ard_rfc_table #(
      .WIDTH (EQID_W),
      .DEPTH (T1_DEPTH),
      .ADDR_W(T1_ADDR_W)
  ) u_t1 (
      .clk         (aclk),
      .packet_valid(valid_reg[T1_STAGE]),
      .packet_bank (bank_reg[T1_STAGE]),
      .packet_addr (t1_index_reg[T1_ADDR_W-1:0]),
      .packet_data (table_packet_data[TBL_T1]),
      .host_en     (table_host_en[TBL_T1]),
      .host_we     (tbl_we),
      .host_bank   (tbl_bank),
      .host_addr   (tbl_addr[T1_ADDR_W-1:0]),
      .host_wdata  (host_value),
      .host_data   (table_host_data[TBL_T1]),
      .busy        (table_busy[TBL_T1])
  );

  // Hold the T1 class until the labels have crossed
  integer stage;
  always @(posedge aclk) begin
    t1_class_reg[T1_CLASS_STAGE] <= table_packet_data[TBL_T1];
    for (stage = T1_CLASS_STAGE + 1; stage <= T3_MUL_STAGE; stage = stage + 1) begin
      t1_class_reg[stage] <= t1_class_reg[stage-1];
    end
  end

  // Phase 2: src_label * count_dlabel + dst_label
  always @(posedge aclk) begin
    cnt_dlabel_reg <= count_reg[{bank_reg[LABEL_STAGE-1], `ARD_BR_CNT_DLABEL}];

    label_product_reg <= {{(T2_INDEX_W - `ARD_LABEL_W) {1'b0}}, src_label} *
        {{(T2_INDEX_W - EQID_W) {1'b0}}, cnt_dlabel_reg};
    dst_label_reg <= dst_label;

    t2_index_reg <= label_product_reg + {{(T2_INDEX_W - `ARD_LABEL_W) {1'b0}}, dst_label_reg};
  end

  always @(posedge aclk) begin
    uncovered_reg <= {uncovered_reg[LAST_STAGE-1:LABEL_STAGE+1], src_uncovered | dst_uncovered};
  end

  ard_rfc_table #(
      .WIDTH (EQID_W),
      .DEPTH (T2_DEPTH),
      .ADDR_W(T2_ADDR_W)
  ) u_t2 (
      .clk         (aclk),
      .packet_valid(valid_reg[T2_STAGE]),
      .packet_bank (bank_reg[T2_STAGE]),
      .packet_addr (t2_index_reg[T2_ADDR_W-1:0]),
      .packet_data (table_packet_data[TBL_T2]),
      .host_en     (table_host_en[TBL_T2]),
      .host_we     (tbl_we),
      .host_bank   (tbl_bank),
      .host_addr   (tbl_addr[T2_ADDR_W-1:0]),
      .host_wdata  (host_value),
      .host_data   (table_host_data[TBL_T2]),
      .busy        (table_busy[TBL_T2])
  );

  // Phase 3: t1_class * count_t2 + t2_class
  always @(posedge aclk) begin
    t2_class_reg[T3_MUL_STAGE]   <= table_packet_data[TBL_T2];
    cnt_t2_reg                   <= count_reg[{bank_reg[T3_MUL_STAGE-1], `ARD_BR_CNT_T2}];

    t3_product_reg               <= t1_class_reg[T3_MUL_STAGE] * cnt_t2_reg;
    t2_class_reg[T3_MUL_STAGE+1] <= t2_class_reg[T3_MUL_STAGE];

    t3_index_reg                 <= t3_product_reg + t2_class_reg[T3_MUL_STAGE+1];
  end

  ard_rfc_table #(
      .WIDTH (EQID_W),
      .DEPTH (T3_DEPTH),
      .ADDR_W(T3_ADDR_W)
  ) u_t3 (
      .clk         (aclk),
      .packet_valid(valid_reg[T3_STAGE]),
      .packet_bank (bank_reg[T3_STAGE]),
      .packet_addr (t3_index_reg[T3_ADDR_W-1:0]),
      .packet_data (table_packet_data[TBL_T3]),
      .host_en     (table_host_en[TBL_T3]),
      .host_we     (tbl_we),
      .host_bank   (tbl_bank),
      .host_addr   (tbl_addr[T3_ADDR_W-1:0]),
      .host_wdata  (host_value),
      .host_data   (table_host_data[TBL_T3]),
      .busy        (table_busy[TBL_T3])
  );

  // Result, forced to no match when either address is uncovered
  assign t3_word = table_packet_data[TBL_T3];
  assign t3_match = valid_reg[LAST_STAGE] && t3_word[`ARD_T3_MATCH_BIT] && !uncovered_reg[LAST_STAGE];

  always @(posedge aclk) begin
    if (!aresetn) begin
      rfc_valid <= 1'b0;
      rfc_match <= 1'b0;
    end else begin
      rfc_valid <= valid_reg[LAST_STAGE];
      rfc_match <= t3_match;
    end
  end

  always @(posedge aclk) begin
    rfc_action <= t3_match ? t3_word[`ARD_T3_ACT_LSB+:`ARD_ACT_W] : {`ARD_ACT_W{1'b0}};
    rfc_rule   <= t3_match ? t3_word[`ARD_T3_RULE_LSB+:RULE_W] : {RULE_W{1'b0}};
  end

  // Decode the table port request
  assign host_own = tbl_id >= `ARD_T_PH0_SPORT && tbl_id <= `ARD_T_BANKREG;
  assign host_table = tbl_id[TBL_SEL_W-1:0] - FIRST_ID[TBL_SEL_W-1:0];
  assign host_value = tbl_wdata;
  assign host_count_sel = {tbl_bank, tbl_addr[1:0]};

  always @(*) begin
    case (host_table)
      TBL_SPORT, TBL_DPORT: host_in_range = {1'b0, tbl_addr} < PORT_LIMIT;
      TBL_PROTO: host_in_range = {1'b0, tbl_addr} < PROTO_LIMIT;
      TBL_T1: host_in_range = {1'b0, tbl_addr} < T1_LIMIT;
      TBL_T2: host_in_range = {1'b0, tbl_addr} < T2_LIMIT;
      TBL_T3: host_in_range = {1'b0, tbl_addr} < T3_LIMIT;
      default: host_in_range = tbl_addr < COUNTS;
    endcase
  end

  // Only a packet read of the same bank blocks a table access
  assign host_conflict = table_busy[host_table][tbl_bank];

  assign host_grant = aresetn && host_state_reg == HOST_IDLE && tbl_req && host_own &&
      !(host_in_range && host_conflict);
  assign host_access = host_grant && host_in_range;

  genvar table_index;
  genvar slot;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_host_en
      assign table_host_en[table_index] = host_access && host_table == table_index;
    end

    for (slot = TABLES; slot < TABLE_SLOTS; slot = slot + 1) begin : g_no_ram
      assign table_busy[slot] = 2'b00;
      assign table_host_data[slot] = {EQID_W{1'b0}};
    end
  endgenerate

  always @(*) begin
    host_state_next = host_state_reg;
    case (host_state_reg)
      HOST_IDLE: if (host_grant) host_state_next = HOST_WAIT;
      HOST_WAIT: host_state_next = HOST_ACK;
      default:   host_state_next = HOST_IDLE;
    endcase
  end

  // Host state and count registers
  integer count;
  always @(posedge aclk) begin
    if (!aresetn) begin
      host_state_reg <= HOST_IDLE;
      host_read_reg  <= 1'b0;
      for (count = 0; count < 2 * COUNTS; count = count + 1) begin
        count_reg[count] <= {EQID_W{1'b0}};
      end
    end else begin
      host_state_reg <= host_state_next;
      host_read_reg  <= host_access && !tbl_we;
      if (host_access && tbl_we && host_table == TBL_BANKREG) begin
        count_reg[host_count_sel] <= host_value;
      end
    end
  end

  always @(posedge aclk) begin
    if (host_grant) begin
      host_table_reg     <= host_table;
      host_count_sel_reg <= host_count_sel;
    end
  end

  // Capture read data in the cycle after the access
  always @(posedge aclk) begin
    if (host_state_reg == HOST_WAIT) begin
      if (!host_read_reg) begin
        host_rdata_reg <= {EQID_W{1'b0}};
      end else if (host_table_reg == TBL_BANKREG) begin
        host_rdata_reg <= count_reg[host_count_sel_reg];
      end else begin
        host_rdata_reg <= table_host_data[host_table_reg];
      end
    end
  end

  assign tbl_ack = host_state_reg == HOST_ACK;
  assign tbl_rdata = {
    {(`ARD_TBL_DATA_W - EQID_W) {1'b0}}, tbl_ack ? host_rdata_reg : {EQID_W{1'b0}}
  };

endmodule
