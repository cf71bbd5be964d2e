// Flow table smoke test

`include "ard_defs.vh"

module ftab_smoke_tb #(
    parameter int BUCKETS = `ARD_FT_BUCKETS,
    parameter int WAYS = `ARD_FT_WAYS
);

  localparam int LAT = `ARD_SLOT_TO_VERDICT;
  localparam int CLS_LAT = `ARD_CLS_LAT;
  localparam int COOKIE_LAT = `ARD_COOKIE_LAT;
  localparam bit SMALL = BUCKETS <= 4;

  // Timeouts in microseconds, indexed by state - 1
  localparam int TMO_SYN_SENT = 100;
  localparam int TMO_SYN_RECV = 100;
  localparam int TMO_ESTABLISHED = 1000;
  localparam int TMO_CLOSING = 50;
  localparam int TMO_CLOSED = 20;
  localparam int TMO_UDP_NEW = 3;
  localparam int TMO_UDP_REPLIED = 30;
  localparam int TMO_ICMP_NEW = 3;
  localparam int TMO_ICMP_REPLIED = 30;
  localparam int TMO_PROXY_SYN_SENT = 50;

  logic clk = 1'b0;
  logic aresetn = 1'b0;

  always #1 clk = !clk;

  // Unit under test
  logic                            op_valid;
  logic [          `ARD_OPB_W-1:0] op_data;
  logic                            hop_valid;
  logic [          `ARD_OPB_W-1:0] hop_data;
  logic [        `ARD_CANON_W-1:0] hop_canon;
  logic                            hop_dir;
  logic [     4*`ARD_FT_BKT_W-1:0] hop_index;
  logic                            cls_valid;
  logic [          `ARD_CLS_W-1:0] cls_data;
  logic [                     1:0] policy_valid;
  logic [        2*`ARD_GEN_W-1:0] policy_gen;
  logic                            nopolicy_fwd;
  logic                            collision_fwd;
  logic [                    15:0] exc_fwd;
  logic [32*`ARD_NUM_TIMEOUTS-1:0] timeouts;
  logic                            init_done;
  logic                            vd_valid;
  logic                            vd_port;
  logic [          `ARD_SEQ_W-1:0] vd_seq;
  logic [           `ARD_VD_W-1:0] vd_data;
  logic                            hres_valid;
  logic [           `ARD_CS_W-1:0] hres_status;
  logic [           `ARD_ST_W-1:0] hres_state;
  logic [                    31:0] hres_age;
  logic [         `ARD_RULE_W-1:0] hres_rule;
  logic [                    31:0] hres_timeout;
  logic [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc;
  logic                            ck_valid;
  logic [          `ARD_CKR_W-1:0] ck_data;
  logic                            desc_valid;
  logic                            desc_port;
  logic [           `ARD_DS_W-1:0] desc_data;
  bit                              keyed = 1'b1;
  logic [                    15:0] rst_gap = 16'd450;
  logic [                    31:0] resend = 32'd1000000;
  logic [         `ARD_STAT_N-1:0] stat_pulse;

  // Flag each statistic that counts one event, and mark a larger count
  // unknown so that only a masked scanner step may carry it
  always_comb begin
    for (int index = 0; index < `ARD_STAT_N; index++) begin
      case (stat_inc[index*`ARD_STAT_INC_W+:`ARD_STAT_INC_W])
        `ARD_STAT_INC_W'(0): stat_pulse[index] = 1'b0;
        `ARD_STAT_INC_W'(1): stat_pulse[index] = 1'b1;
        default: stat_pulse[index] = 1'bx;
      endcase
    end
  end

  ard_hash u_hash (
      .aclk      (clk),
      .aresetn   (aresetn),
      .op_valid  (op_valid),
      .op_data   (op_data),
      .hash_salt0(32'h9E3779B9),
      .hash_salt1(32'h7F4A7C15),
      .hop_valid (hop_valid),
      .hop_data  (hop_data),
      .hop_canon (hop_canon),
      .hop_dir   (hop_dir),
      .hop_index (hop_index)
  );

  ard_ftab #(
      .BUCKETS(BUCKETS),
      .WAYS   (WAYS)
  ) u_ftab (
      .aclk         (clk),
      .aresetn      (aresetn),
      .hop_valid    (hop_valid),
      .hop_data     (hop_data),
      .hop_canon    (hop_canon),
      .hop_dir      (hop_dir),
      .hop_index    (hop_index),
      .cls_valid    (cls_valid),
      .cls_data     (cls_data),
      .policy_valid (policy_valid),
      .policy_gen   (policy_gen),
      .nopolicy_fwd (nopolicy_fwd),
      .collision_fwd(collision_fwd),
      .exc_fwd      (exc_fwd),
      .timeouts     (timeouts),
      .ck_valid     (ck_valid),
      .ck_data      (ck_data),
      .px_adv_mss   (16'd1460),
      .px_adv_wscale(4'd7),
      .px_mss       ({16'd1460, 16'd1440, 16'd1220, 16'd536}),
      .px_rst_gap   (rst_gap),
      .px_resend    (resend),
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

  localparam logic [7:0] F_FIN = 8'h01;
  localparam logic [7:0] F_SYN = 8'h02;
  localparam logic [7:0] F_RST = 8'h04;
  localparam logic [7:0] F_ACK = 8'h10;
  localparam logic [`ARD_STAT_N-1:0] S_EXC = `ARD_STAT_N'(1) << `ARD_STAT_EXCEPTION;
  localparam logic [`ARD_STAT_N-1:0] S_COLL = `ARD_STAT_N'(1) << `ARD_STAT_COLLISION;
  localparam logic [`ARD_STAT_N-1:0] S_OOS = `ARD_STAT_N'(1) << `ARD_STAT_OUT_OF_STATE;
  localparam logic [`ARD_STAT_N-1:0] S_INS = `ARD_STAT_N'(1) << `ARD_STAT_INSERT;
  localparam logic [`ARD_STAT_N-1:0] S_REM = `ARD_STAT_N'(1) << `ARD_STAT_REMOVE;

  // Reference hashes, written from the specification
  function automatic logic [31:0] crc_ref(input logic [303:0] data, input logic [31:0] poly);
    logic [31:0] crc = 32'hFFFFFFFF;
    for (int i = 0; i < 38; i++) begin
      crc ^= {24'd0, data[8*i+:8]};
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? (crc >> 1) ^ poly : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] crc_bytes(input byte bytes[], input logic [31:0] poly);
    logic [31:0] crc = 32'hFFFFFFFF;
    foreach (bytes[i]) begin
      crc ^= {24'd0, bytes[i]};
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? (crc >> 1) ^ poly : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Flow description used by the stimulus
  typedef struct {
    bit           fam;
    logic [127:0] src;
    logic [127:0] dst;
    logic [15:0]  sport;
    logic [15:0]  dport;
    logic [7:0]   proto;
  } flow_t;

  function automatic flow_t flow4(input logic [31:0] src, input logic [15:0] sport,
                                  input logic [31:0] dst, input logic [15:0] dport,
                                  input logic [7:0] proto);
    flow_t f;
    f.fam   = 1'b0;
    f.src   = {src, 96'd0};
    f.dst   = {dst, 96'd0};
    f.sport = sport;
    f.dport = dport;
    f.proto = proto;
    return f;
  endfunction

  function automatic flow_t reverse(input flow_t f);
    flow_t r = f;
    r.src   = f.dst;
    r.dst   = f.src;
    r.sport = f.dport;
    r.dport = f.sport;
    return r;
  endfunction

  // Canonical key and side, as the specification defines them
  function automatic logic [`ARD_CANON_W-1:0] canon_ref(input flow_t f, output bit side);
    logic [143:0] a;
    logic [143:0] b;
    logic [143:0] lo;
    logic [143:0] hi;
    logic [7:0] icmp_type = f.dport[15:8];
    bit echo = (f.proto == 1 && !f.fam && (icmp_type == 8 || icmp_type == 0)) ||
        (f.proto == 58 && f.fam && (icmp_type == 128 || icmp_type == 129));
    a = {f.src, f.sport};
    b = {f.dst, echo ? f.sport : f.dport};
    side = a > b;
    lo = side ? b : a;
    hi = side ? a : b;
    return {f.proto, hi[15:0], lo[15:0], hi[143:16], lo[143:16], f.fam};
  endfunction

  function automatic logic [4*`ARD_FT_BKT_W-1:0] index_ref(input flow_t f);
    bit side;
    logic [303:0] k = {7'd0, canon_ref(f, side)};
    logic [31:0] m1 = crc_ref(k, 32'hEDB88320) + 32'h9E3779B9;
    logic [31:0] m2 = crc_ref(k, 32'h82F63B78) + 32'h7F4A7C15;
    return {m2[25:16], m2[9:0], m1[25:16], m1[9:0]};
  endfunction

  // Time base and slot rotation
  int unsigned cyc = 0;
  int unsigned pseq[2] = '{0, 0};
  logic fmark = 1'b0;
  logic [`ARD_RULE_W-1:0] frule = `ARD_RULE_NONE;
  bit epoch = 1'b0;

  function automatic int unsigned now_at(input int unsigned slot);
    return slot / `ARD_TICK_CYCLES;
  endfunction

  // Expected outputs by the cycle they show
  typedef struct {
    bit pkt;
    bit host;
    bit port;
    logic [`ARD_SEQ_W-1:0] seq;
    bit fwd;
    logic [`ARD_RSN_W-1:0] reason;
    logic [`ARD_RULE_W-1:0] rule;
    logic [`ARD_ST_W-1:0] state;
    logic [`ARD_CS_W-1:0] status;
    logic [31:0] age;
    logic [31:0] timeout;
    logic [`ARD_STAT_N-1:0] stat_mask;
    logic [`ARD_STAT_N-1:0] stat_value;
    bit either;
    bit free;
    bit mark;
    bit xlate;
    bit px;
    logic [`ARD_VD_W-1:0] px_vd;
    logic [`ARD_DS_W-1:0] px_desc;
    string name;
  } expect_t;

  function automatic expect_t blank_expect(input string name);
    expect_t e;
    e.pkt = 1'b0;
    e.host = 1'b0;
    e.port = 1'b0;
    e.seq = '0;
    e.fwd = 1'b0;
    e.reason = '0;
    e.rule = '0;
    e.state = '0;
    e.status = '0;
    e.age = '0;
    e.timeout = '0;
    e.stat_mask = '0;
    e.stat_value = '0;
    e.either = 1'b0;
    e.free = 1'b0;
    e.mark = 1'b0;
    e.xlate = 1'b0;
    e.px = 1'b0;
    e.px_vd = '0;
    e.px_desc = '0;
    e.name = name;
    return e;
  endfunction

  expect_t expect_at[int unsigned];
  logic [`ARD_CLS_W:0] cls_at[int unsigned];
  int errors = 0;
  int checks = 0;
  int removed_entries = 0;
  bit started = 1'b0;
  bit in_reset = 1'b0;

  always @(posedge clk) in_reset <= !aresetn;
  int reasons[16];
  int collision_pulses = 0;

  // Hash check of every operation, against the reference
  flow_t flow_at[int unsigned];

  always @(negedge clk) begin
    if (aresetn && hop_valid && flow_at.exists(cyc)) begin
      bit side;
      logic [`ARD_CANON_W-1:0] canon;
      canon = canon_ref(flow_at[cyc], side);
      if (hop_canon !== canon || hop_dir !== side || hop_index !== index_ref(flow_at[cyc])) begin
        $error("hash: cycle %0d canon %b side %b index %h/%h differ from the reference", cyc,
               hop_canon === canon, hop_dir === side, hop_index, index_ref(flow_at[cyc]));
        errors++;
      end
      flow_at.delete(cyc);
    end
  end

  // Classification arrives with the hashed operation
  always @(negedge clk) begin
    if (cls_at.exists(cyc)) begin
      {cls_valid, cls_data} = cls_at[cyc];
      cls_at.delete(cyc);
    end else begin
      cls_valid = 1'b0;
      cls_data  = '0;
    end
  end

  // Cookie result, ARD_COOKIE_LAT after the slot, keyed unless a case says otherwise
  logic [`ARD_CKR_W-1:0] ck_at[int unsigned];

  always @(negedge clk) begin
    ck_valid = 1'b0;
    ck_data  = '0;
    ck_data[`ARD_CKR_KEYED_LSB] = keyed;
    if (ck_at.exists(cyc)) begin
      ck_valid = 1'b1;
      ck_data  = ck_at[cyc];
      ck_at.delete(cyc);
    end
  end

  // Output check every cycle, and quiet outputs in reset
  always @(negedge clk) begin
    if (!aresetn && in_reset && started && (vd_valid !== 1'b0 || hres_valid !== 1'b0 || stat_pulse !== '0 ||
                                init_done !== 1'b0)) begin
      $error("reset: outputs not quiet (vd=%b hres=%b stat=%h init_done=%b)", vd_valid, hres_valid,
             stat_pulse, init_done);
      errors++;
    end
    if (aresetn) begin
      if (expect_at.exists(cyc)) begin
        expect_t e;
        e = expect_at[cyc];
        checks++;
        if (vd_valid !== e.pkt || hres_valid !== e.host) begin
          $error("%s: valid vd=%b hres=%b, expected %b %b", e.name, vd_valid, hres_valid, e.pkt,
                 e.host);
          errors++;
        end
        if (e.free) begin
          e.stat_mask = '0;
        end else if (e.pkt && e.either) begin
          // Either placed or turned away by a full candidate set
          bit placed;
          bit refused;
          placed = vd_data[`ARD_VD_FWD_LSB] === 1'b1 &&
              vd_data[`ARD_VD_RSN_LSB+:`ARD_RSN_W] === `ARD_RSN_FWD_FLOW &&
              vd_data[`ARD_VD_STATE_LSB+:`ARD_ST_W] === `ARD_ST_SYN_SENT &&
              stat_pulse === (`ARD_STAT_N'(1) << `ARD_STAT_INSERT);
          refused = vd_data[`ARD_VD_FWD_LSB] === collision_fwd &&
              vd_data[`ARD_VD_RSN_LSB+:`ARD_RSN_W] === `ARD_RSN_COLLISION &&
              vd_data[`ARD_VD_STATE_LSB+:`ARD_ST_W] === `ARD_ST_NONE &&
              stat_pulse === (`ARD_STAT_N'(1) << `ARD_STAT_COLLISION);
          if (!(placed || refused) || vd_port !== e.port || vd_seq !== e.seq) begin
            $error("%s: neither placed nor refused (data %h, stat %h)", e.name, vd_data,
                   stat_pulse);
            errors++;
          end
          e.stat_mask = '0;
        end else if (e.pkt && (vd_port !== e.port || vd_seq !== e.seq ||
            vd_data[`ARD_VD_FWD_LSB] !== e.fwd ||
            vd_data[`ARD_VD_RSN_LSB+:`ARD_RSN_W] !== e.reason ||
            vd_data[`ARD_VD_RULE_LSB+:`ARD_RULE_W] !== e.rule ||
            vd_data[`ARD_VD_STATE_LSB+:`ARD_ST_W] !== e.state)) begin
          $error(
              "%s: verdict fwd=%0d reason=%0d rule=%0d state=%0d port=%0d seq=%0d, expected %0d %0d %0d %0d %0d %0d",
              e.name, vd_data[`ARD_VD_FWD_LSB], vd_data[`ARD_VD_RSN_LSB+:`ARD_RSN_W],
              vd_data[`ARD_VD_RULE_LSB+:`ARD_RULE_W], vd_data[`ARD_VD_STATE_LSB+:`ARD_ST_W],
              vd_port, vd_seq, e.fwd, e.reason, e.rule, e.state, e.port, e.seq);
          errors++;
        end
        if (e.pkt && !e.either && (vd_data[`ARD_VD_MARK_LSB] !== e.mark ||
            desc_valid !== e.mark || vd_data[`ARD_VD_XLATE_LSB] !== e.xlate)) begin
          $error("%s: mark %b, descriptor %b, translation %b, expected %b %b %b", e.name,
                 vd_data[`ARD_VD_MARK_LSB], desc_valid, vd_data[`ARD_VD_XLATE_LSB], e.mark,
                 e.mark, e.xlate);
          errors++;
        end
        if (e.pkt && e.px && vd_data[`ARD_VD_W-1:`ARD_VD_XSEL_LSB] !==
            e.px_vd[`ARD_VD_W-1:`ARD_VD_XSEL_LSB]) begin
          $error("%s: translation sel %b offset %0d value %h checksum %h, expected %b %0d %h %h",
                 e.name, vd_data[`ARD_VD_XSEL_LSB], vd_data[`ARD_VD_XOFF_LSB+:8],
                 vd_data[`ARD_VD_XVAL_LSB+:32], vd_data[`ARD_VD_XCSUM_LSB+:16],
                 e.px_vd[`ARD_VD_XSEL_LSB], e.px_vd[`ARD_VD_XOFF_LSB+:8],
                 e.px_vd[`ARD_VD_XVAL_LSB+:32], e.px_vd[`ARD_VD_XCSUM_LSB+:16]);
          errors++;
        end
        if (e.pkt && e.px && e.mark && (desc_data !== e.px_desc || desc_port !== e.port)) begin
          $error(
              "%s: descriptor kind %0d A %h/%h/%h B %h/%h/%h options %0d/%0d, expected %0d A %h/%h/%h B %h/%h/%h options %0d/%0d",
              e.name, desc_data[`ARD_DS_KIND_LSB+:3], desc_data[`ARD_DS_SEQA_LSB+:32],
              desc_data[`ARD_DS_ACKA_LSB+:32], desc_data[`ARD_DS_WINA_LSB+:16],
              desc_data[`ARD_DS_SEQB_LSB+:32], desc_data[`ARD_DS_ACKB_LSB+:32],
              desc_data[`ARD_DS_WINB_LSB+:16], desc_data[`ARD_DS_MSS_LSB+:16],
              desc_data[`ARD_DS_WS_LSB+:4], e.px_desc[`ARD_DS_KIND_LSB+:3],
              e.px_desc[`ARD_DS_SEQA_LSB+:32], e.px_desc[`ARD_DS_ACKA_LSB+:32],
              e.px_desc[`ARD_DS_WINA_LSB+:16], e.px_desc[`ARD_DS_SEQB_LSB+:32],
              e.px_desc[`ARD_DS_ACKB_LSB+:32], e.px_desc[`ARD_DS_WINB_LSB+:16],
              e.px_desc[`ARD_DS_MSS_LSB+:16], e.px_desc[`ARD_DS_WS_LSB+:4]);
          errors++;
        end
        if (e.host && !e.free && (hres_status !== e.status || hres_state !== e.state ||
            hres_rule !== e.rule || hres_age !== e.age || hres_timeout !== e.timeout)) begin
          $error(
              "%s: host result status=%0d state=%0d rule=%0d age=%0d timeout=%0d, expected %0d %0d %0d %0d %0d",
              e.name, hres_status, hres_state, hres_rule, hres_age, hres_timeout, e.status,
              e.state, e.rule, e.age, e.timeout);
          errors++;
        end
        if ((stat_pulse & e.stat_mask) !== (e.stat_value & e.stat_mask)) begin
          $error("%s: statistics %h, expected %h under mask %h", e.name, stat_pulse, e.stat_value,
                 e.stat_mask);
          errors++;
        end
        expect_at.delete(cyc);
      end else if (vd_valid !== 1'b0 || hres_valid !== 1'b0 || stat_pulse !== '0 ||
                   desc_valid !== 1'b0) begin
        $error("cycle %0d: output without an operation (vd=%b hres=%b stat=%h)", cyc, vd_valid,
               hres_valid, stat_pulse);
        errors++;
      end
      if (vd_valid === 1'b1) reasons[vd_data[`ARD_VD_RSN_LSB+:`ARD_RSN_W]]++;
      if (!$isunknown(stat_inc[`ARD_STAT_REMOVE*`ARD_STAT_INC_W+:`ARD_STAT_INC_W])) begin
        removed_entries += int'(stat_inc[`ARD_STAT_REMOVE*`ARD_STAT_INC_W+:`ARD_STAT_INC_W]);
      end
      if (stat_pulse[`ARD_STAT_COLLISION] === 1'b1) collision_pulses++;
    end
  end

  // Cookie and proxy outcome of the next packet
  logic [`ARD_CKR_W-1:0] px_cookie;
  bit px_cookie_set = 1'b0;
  bit px_next = 1'b0;
  bit px_mark = 1'b0;
  bit px_xlate = 1'b0;
  logic [`ARD_VD_W-1:0] px_vd;
  logic [`ARD_DS_W-1:0] px_desc;
  logic [15:0] px_csum = '0;
  logic [7:0] px_l4off = '0;
  logic [1:0] px_vlans = '0;

  // Operations are booked on slots ahead of time, so that slots can be adjacent
  logic [`ARD_OPB_W-1:0] op_at[int unsigned];
  int unsigned booked = 0;
  int unsigned earliest = 0;
  int unsigned last_slot = 0;

  bit direct_drive = 1'b0;

  always @(negedge clk) begin
    if (direct_drive) begin
      // The reset case drives its own operation
    end else if (op_at.exists(cyc + 1)) begin
      op_valid <= 1'b1;
      op_data  <= op_at[cyc+1];
      op_at.delete(cyc + 1);
    end else begin
      op_valid <= 1'b0;
      op_data  <= '0;
    end
  end

  task automatic issue(input logic [`ARD_OPB_W-1:0] op, input int slot_kind, input flow_t f,
                       input bit has_flow, input logic [`ARD_CLS_W-1:0] cls, input expect_t e);
    int unsigned slot = cyc + 2;
    if (slot <= booked) slot = booked + 1;
    if (slot < earliest) slot = earliest;
    while (slot % 3 != slot_kind) slot++;
    `ARD_OPB_NOW(op) = now_at(slot);
    `ARD_OPB_EPOCH(op) = epoch;
    `ARD_OPB_FMARK(op) = fmark;
    `ARD_OPB_FRULE(op) = frule;
    op_at[slot] = op;
    if (px_cookie_set) begin
      ck_at[slot+COOKIE_LAT-1] = px_cookie;
      px_cookie_set = 1'b0;
    end
    cls_at[slot+CLS_LAT-1] = {1'b1, cls};
    if (has_flow) flow_at[slot+CLS_LAT-1] = f;
    expect_at[slot+LAT-1] = e;
    booked = slot;
    last_slot = slot;
    while (cyc + 2 < slot) @(negedge clk);
  endtask

  function automatic logic [`ARD_CLS_W-1:0] cls_of(input bit match,
                                                   input logic [`ARD_ACT_W-1:0] action,
                                                   input logic [`ARD_RULE_W-1:0] rule);
    logic [`ARD_CLS_W-1:0] c = '0;
    c[`ARD_CLS_MATCH_LSB] = match;
    c[`ARD_CLS_ACT_LSB+:`ARD_ACT_W] = action;
    c[`ARD_CLS_RULE_LSB+:`ARD_RULE_W] = match ? rule : `ARD_RULE_NONE;
    return c;
  endfunction

  // Packet on a port with its expected verdict
  task automatic packet(
      input string name, input bit port, input flow_t f, input logic [7:0] flags,
      input logic [31:0] seq_no, input logic [31:0] ack_no, input logic [15:0] win,
      input logic [15:0] paylen, input logic [`ARD_CLS_W-1:0] cls, input bit fwd,
      input logic [`ARD_RSN_W-1:0] reason, input logic [`ARD_ST_W-1:0] state,
      input logic [`ARD_STAT_N-1:0] stats = '0, input logic [`ARD_EXC_W-1:0] exc = 0,
      input bit frag = 0, input bit wsok = 0, input logic [3:0] wscale = 0);
    logic [`ARD_OPB_W-1:0] op = '0;
    logic [`ARD_KEY_W-1:0] key = '0;
    expect_t e;
    `ARD_KEY_EXC(key) = exc;
    `ARD_KEY_FAM(key) = f.fam;
    `ARD_KEY_SRC(key) = f.src;
    `ARD_KEY_DST(key) = f.dst;
    `ARD_KEY_SPORT(key) = f.sport;
    `ARD_KEY_DPORT(key) = f.dport;
    `ARD_KEY_PROTO(key) = f.proto;
    `ARD_KEY_FRAG(key) = frag;
    `ARD_KEY_FLAGS(key) = flags;
    `ARD_KEY_SEQ(key) = seq_no;
    `ARD_KEY_ACK(key) = ack_no;
    `ARD_KEY_WIN(key) = win;
    `ARD_KEY_WSCALE(key) = wscale;
    `ARD_KEY_WSOK(key) = wsok;
    `ARD_KEY_PAYLEN(key) = paylen;
    `ARD_KEY_PSEQ(key) = pseq[port];
    `ARD_KEY_CSUM(key) = px_csum;
    `ARD_KEY_L4OFF(key) = px_l4off;
    `ARD_KEY_NVLAN(key) = px_vlans;
    `ARD_OPB_KIND(op) = `ARD_OP_PKT;
    `ARD_OPB_PORT(op) = port;
    `ARD_OPB_KEY(op) = key;
    e = blank_expect(name);
    e.mark = px_mark;
    e.xlate = px_xlate;
    e.px = px_next;
    e.px_vd = px_vd;
    e.px_desc = px_desc;
    px_next = 1'b0;
    px_mark = 1'b0;
    px_xlate = 1'b0;
    e.pkt = 1'b1;
    e.port = port;
    e.seq = pseq[port][`ARD_SEQ_W-1:0];
    e.fwd = fwd;
    e.reason = reason;
    e.rule = (reason == `ARD_RSN_EXCEPTION || reason == `ARD_RSN_NO_POLICY) ?
        `ARD_RULE_NONE : cls[`ARD_CLS_RULE_LSB+:`ARD_RULE_W];
    e.state = state;
    e.stat_mask = '1;
    e.stat_value = stats;
    pseq[port]++;
    issue(op, port ? `ARD_SLOT_PORT1 : `ARD_SLOT_PORT0, f, exc == 0, cls, e);
  endtask

  // Lone SYN of a new flow on port 0 that may find its candidates full
  task automatic packet_any(input string name, input flow_t f, input logic [`ARD_CLS_W-1:0] cls);
    logic [`ARD_OPB_W-1:0] op = '0;
    logic [`ARD_KEY_W-1:0] key = '0;
    expect_t e = blank_expect("");
    `ARD_KEY_FAM(key) = f.fam;
    `ARD_KEY_SRC(key) = f.src;
    `ARD_KEY_DST(key) = f.dst;
    `ARD_KEY_SPORT(key) = f.sport;
    `ARD_KEY_DPORT(key) = f.dport;
    `ARD_KEY_PROTO(key) = f.proto;
    `ARD_KEY_FLAGS(key) = F_SYN;
    `ARD_KEY_SEQ(key) = 32'd99;
    `ARD_KEY_WIN(key) = 16'd100;
    `ARD_KEY_PSEQ(key) = pseq[0];
    `ARD_OPB_KIND(op) = `ARD_OP_PKT;
    `ARD_OPB_KEY(op) = key;
    e.name = name;
    e.pkt = 1'b1;
    e.seq = pseq[0][`ARD_SEQ_W-1:0];
    e.either = 1'b1;
    pseq[0]++;
    issue(op, `ARD_SLOT_PORT0, f, 1'b1, cls, e);
  endtask

  // Host flow command in the maintenance slot
  task automatic host(input string name, input logic [`ARD_OP_W-1:0] kind, input flow_t f,
                      input logic [`ARD_ST_W-1:0] state_arg, input logic [31:0] tmo_arg,
                      input logic [`ARD_RULE_W-1:0] rule_arg, input logic [`ARD_CS_W-1:0] status,
                      input logic [`ARD_ST_W-1:0] state, input logic [`ARD_RULE_W-1:0] rule,
                      input logic [31:0] age, input logic [31:0] timeout,
                      input logic [`ARD_STAT_N-1:0] stats = '0);
    logic [`ARD_OPB_W-1:0] op = '0;
    logic [`ARD_KEY_W-1:0] key = '0;
    expect_t e;
    `ARD_KEY_FAM(key) = f.fam;
    `ARD_KEY_SRC(key) = f.src;
    `ARD_KEY_DST(key) = f.dst;
    `ARD_KEY_SPORT(key) = f.sport;
    `ARD_KEY_DPORT(key) = f.dport;
    `ARD_KEY_PROTO(key) = f.proto;
    `ARD_OPB_KIND(op) = kind;
    `ARD_OPB_HSTATE(op) = state_arg;
    `ARD_OPB_HTMO(op) = tmo_arg;
    `ARD_OPB_HRULE(op) = rule_arg;
    `ARD_OPB_KEY(op) = key;
    e = blank_expect(name);
    e.host = 1'b1;
    e.status = status;
    e.state = state;
    e.rule = rule;
    e.age = age;
    e.timeout = timeout;
    e.stat_mask = '1;
    e.stat_value = stats;
    issue(op, `ARD_SLOT_MAINT, f, 1'b1, '0, e);
  endtask

  // Scanner step, whose removals are counted but not predicted
  task automatic scan(input logic [`ARD_FT_BKT_W-1:0] index);
    logic [`ARD_OPB_W-1:0] op = '0;
    flow_t none;
    expect_t e = blank_expect("scan");
    e.stat_mask = ~(`ARD_STAT_N'(1) << `ARD_STAT_REMOVE);
    `ARD_OPB_KIND(op) = `ARD_OP_SCAN;
    `ARD_OPB_SCAN(op) = index;
    issue(op, `ARD_SLOT_MAINT, none, 1'b0, '0, e);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Book the next operations no earlier than this slot
  task automatic from_slot(input int unsigned slot);
    earliest = slot;
    while (cyc + 2 < slot) @(negedge clk);
  endtask

  // First slot of a kind that lies the given number of cycles before a tick
  function automatic int unsigned slot_before_tick(input int unsigned after, input int lead);
    int unsigned slot = after;
    while (((slot + lead) % `ARD_TICK_CYCLES) != 0) slot++;
    return slot;
  endfunction

  `include "ftab_smoke_cases.svh"

  initial begin
    static byte check_bytes[] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    op_valid = 1'b0;
    op_data = '0;
    cls_valid = 1'b0;
    cls_data = '0;
    policy_valid = 2'b01;
    policy_gen = '0;
    nopolicy_fwd = 1'b0;
    collision_fwd = 1'b1;
    exc_fwd = 16'h0004;
    timeouts = {
      32'(TMO_PROXY_SYN_SENT),
      32'(TMO_ICMP_REPLIED),
      32'(TMO_ICMP_NEW),
      32'(TMO_UDP_REPLIED),
      32'(TMO_UDP_NEW),
      32'(TMO_CLOSED),
      32'(TMO_CLOSING),
      32'(TMO_ESTABLISHED),
      32'(TMO_SYN_RECV),
      32'(TMO_SYN_SENT)
    };

    $display("smoke: reference hashes on the check string");
    if (crc_bytes(
            check_bytes, 32'hEDB88320
        ) != 32'hCBF43926 || crc_bytes(
            check_bytes, 32'h82F63B78
        ) != 32'hE3069283) begin
      $error("smoke: reference CRC functions are wrong");
      errors++;
    end

    $display("smoke: reset, %0d buckets by %0d ways", BUCKETS, WAYS);
    repeat (5) @(negedge clk);
    started = 1'b1;
    aresetn = 1'b1;
    while (!init_done) @(negedge clk);
    $display("smoke: init sweep done at cycle %0d", cyc);
    if (cyc < BUCKETS) begin
      $error("smoke: init_done before %0d cycles", BUCKETS);
      errors++;
    end

    run_cases();

    idle(LAT + 8);
    if (expect_at.num() != 0) begin
      $error("smoke: %0d expected outputs never came", expect_at.num());
      errors++;
    end
    $display("smoke: %0d outputs checked, %0d entries removed and %0d COLLISION pulses", checks,
             removed_entries, collision_pulses);
    $display("smoke: verdicts by reason %p", reasons);
    if (errors == 0) begin
      $display("smoke: PASS");
      $display("1 passed, 0 failed");
    end else begin
      $display("smoke: FAIL with %0d errors", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

  always @(posedge clk) begin
    if (aresetn) cyc <= cyc + 1;
  end

  initial begin
    #4000000;
    $error("smoke: time-out");
    $finish;
  end

endmodule
