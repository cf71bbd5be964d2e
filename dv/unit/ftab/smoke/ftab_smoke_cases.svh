// Directed cases of the flow table smoke test

localparam logic [`ARD_RULE_W-1:0] R_CREATE = 10;
localparam logic [`ARD_RULE_W-1:0] R_ALLOW = 11;
localparam logic [`ARD_RULE_W-1:0] R_CHECK = 12;
localparam logic [`ARD_RULE_W-1:0] R_DENY = 13;
localparam logic [`ARD_RULE_W-1:0] R_HOST = 77;

// Outcomes of the collision case, by flow number
bit inserted[int];
bit collect_outcomes = 1'b0;

always @(negedge clk) begin
  if (aresetn && vd_valid && vd_port == 1'b0 && collect_outcomes) begin
    inserted[int'(vd_seq)] = vd_data[`ARD_VD_RSN_LSB+:`ARD_RSN_W] == `ARD_RSN_FWD_FLOW;
  end
end

task automatic rows_before_lookup();
  flow_t f = flow4(32'h0A000063, 16'd1111, 32'h0A000064, 16'd2222, `ARD_PROTO_TCP);
  flow_t gre = flow4(32'h0A000063, 16'd0, 32'h0A000064, 16'd0, 8'd47);
  flow_t unreach = flow4(32'h0A000063, 16'd0, 32'h0A000064, 16'h0300, `ARD_PROTO_ICMP);
  $display("smoke: rows before the lookup");
  packet("exception dropped", 0, f, F_SYN, 1, 0, 100, 0, cls_of(1, `ARD_ACT_CREATE, R_CREATE),
         0, `ARD_RSN_EXCEPTION, 0, S_EXC, .exc(`ARD_EXC_MAC_ERROR));
  packet("exception forwarded", 1, f, F_SYN, 1, 0, 100, 0, cls_of(1, `ARD_ACT_CREATE, R_CREATE),
         1, `ARD_RSN_EXCEPTION, 0, S_EXC, .exc(`ARD_EXC_L2_RUNT));
  epoch = 1'b1;
  packet("no policy", 0, f, F_SYN, 1, 0, 100, 0, cls_of(1, `ARD_ACT_CREATE, R_CREATE), 0,
         `ARD_RSN_NO_POLICY, 0);
  epoch = 1'b0;
  packet("fragment", 1, f, 8'h00, 0, 0, 0, 0, cls_of(1, `ARD_ACT_ALLOW, R_ALLOW), 1,
         `ARD_RSN_FWD_STATELESS, 0, .frag(1));
  packet("other protocol denied", 0, gre, 8'h00, 0, 0, 0, 0, cls_of(1, `ARD_ACT_DENY, R_DENY), 0,
         `ARD_RSN_DENY_RULE, 0);
  packet("icmp unreachable, default", 1, unreach, 8'h00, 0, 0, 0, 0,
         cls_of(0, `ARD_ACT_DENY, 0), 0, `ARD_RSN_DEFAULT, 0);

  // Unassigned action codes act as DENY
  packet("code 5 rule on a lone SYN", 0, f, F_SYN, 1, 0, 100, 0, cls_of(1, 3'd5, R_CREATE), 0,
         `ARD_RSN_DENY_RULE, 0);
  packet("code 6 rule on a stateless packet", 1, gre, 8'h00, 0, 0, 0, 0, cls_of(1, 3'd6, R_ALLOW),
         0, `ARD_RSN_DENY_RULE, 0);
  packet("code 7 default", 0, unreach, 8'h00, 0, 0, 0, 0, cls_of(0, 3'd7, 0), 0,
         `ARD_RSN_DEFAULT, 0);
endtask

// SYN on port 0 and SYN+ACK on port 1 in adjacent slots, data, out of window, FIN close
task automatic tcp_handshake_and_close();
  flow_t a = flow4(32'h0A000001, 16'd1000, 32'h0A000002, 16'd80, `ARD_PROTO_TCP);
  flow_t b = reverse(a);
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  logic [`ARD_CLS_W-1:0] allow = cls_of(1, `ARD_ACT_ALLOW, R_ALLOW);
  logic [`ARD_CLS_W-1:0] check = cls_of(1, `ARD_ACT_CHECK, R_CHECK);
  $display("smoke: TCP handshake across the ports, data and FIN close");
  packet("syn", 0, a, F_SYN, 1000, 0, 1000, 0, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_SYN_SENT, S_INS, .wsok(1), .wscale(2));
  packet("syn+ack next slot", 1, b, F_SYN | F_ACK, 5000, 1001, 2000, 0, allow, 1,
         `ARD_RSN_FWD_RULE, `ARD_ST_SYN_RECV, .wsok(1), .wscale(3));
  packet("ack", 0, a, F_ACK, 1001, 5001, 500, 0, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_ESTABLISHED);
  packet("data a", 0, a, F_ACK, 1001, 5001, 600, 100, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_ESTABLISHED);
  // The packet before grew the limits, so these compares must use its values
  packet("data a same side next slot", 1, a, F_ACK, 1101, 5001, 550, 50, create, 1,
         `ARD_RSN_FWD_FLOW, `ARD_ST_ESTABLISHED);
  packet("data b", 1, b, F_ACK, 5001, 1151, 300, 200, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_ESTABLISHED);
  packet("out of window", 0, a, F_ACK, 1001001, 5201, 500, 10, create, 0, `ARD_RSN_OUT_OF_STATE,
         `ARD_ST_ESTABLISHED, S_OOS);
  packet("fin a", 0, a, F_FIN | F_ACK, 1151, 5201, 500, 0, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_CLOSING);
  packet("ack of fin a next slot", 1, b, F_ACK, 5201, 1152, 300, 0, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_CLOSING);
  packet("fin b", 1, b, F_FIN | F_ACK, 5201, 1152, 300, 0, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_CLOSING);
  packet("last ack", 0, a, F_ACK, 1152, 5202, 500, 0, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_CLOSED);
  packet("last ack again", 0, a, F_ACK, 1152, 5202, 500, 0, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_CLOSED);
endtask

task automatic tcp_reset();
  flow_t c = flow4(32'h0A000003, 16'd2000, 32'h0A000002, 16'd80, `ARD_PROTO_TCP);
  flow_t b = reverse(c);
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  $display("smoke: TCP reset");
  packet("rst syn", 0, c, F_SYN, 7000, 0, 1000, 0, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_SYN_SENT, S_INS);
  packet("rst syn+ack", 1, b, F_SYN | F_ACK, 9000, 7001, 1000, 0, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_SYN_RECV);
  packet("rst ack", 0, c, F_ACK, 7001, 9001, 1000, 0, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_ESTABLISHED);
  packet("rst in window", 0, c, F_RST, 7001, 0, 0, 0, create, 1, `ARD_RSN_FWD_FLOW, 0, S_REM);
  packet("after rst", 0, c, F_ACK, 7001, 9001, 1000, 0, create, 0, `ARD_RSN_NO_ENTRY, 0);
endtask

task automatic udp_and_icmp();
  flow_t d = flow4(32'h0A000004, 16'd53000, 32'h0A000005, 16'd53, `ARD_PROTO_UDP);
  flow_t request = flow4(32'h0A000006, 16'd77, 32'h0A000007, 16'h0800, `ARD_PROTO_ICMP);
  flow_t reply = flow4(32'h0A000007, 16'd77, 32'h0A000006, 16'h0000, `ARD_PROTO_ICMP);
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  logic [`ARD_CLS_W-1:0] check = cls_of(1, `ARD_ACT_CHECK, R_CHECK);
  $display("smoke: UDP and ICMP echo");
  packet("udp first", 0, d, 0, 0, 0, 0, 20, create, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW, S_INS);
  packet("udp reply next slot", 1, reverse(d), 0, 0, 0, 0, 20, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_UDP_REPLIED);
  packet("echo request", 0, request, 0, 0, 0, 0, 56, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_ICMP_NEW, S_INS);
  packet("echo reply next slot", 1, reply, 0, 0, 0, 0, 56, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_ICMP_REPLIED);
endtask

// Two new flows of one bucket in adjacent slots, and a host insert right after
task automatic same_bucket_inserts();
  flow_t f[3];
  logic [`ARD_FT_BKT_W-1:0] first_bucket;
  int found = 1;
  int unsigned port = 6000;
  int idx_w = BUCKETS > 1 ? $clog2(BUCKETS) : 1;
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  logic [`ARD_CLS_W-1:0] check = cls_of(1, `ARD_ACT_CHECK, R_CHECK);
  $display("smoke: back-to-back inserts into one bucket");
  f[0] = flow4(32'h0A000101, 16'(port), 32'h0A000102, 16'd5000, `ARD_PROTO_UDP);
  first_bucket = index_ref(f[0])[`ARD_FT_BKT_W-1:0] & ((1 << idx_w) - 1);
  while (found < 3) begin
    port++;
    f[found] = flow4(32'h0A000101, 16'(port), 32'h0A000102, 16'd5000, `ARD_PROTO_UDP);
    if ((index_ref(f[found])[`ARD_FT_BKT_W-1:0] & ((1 << idx_w) - 1)) == first_bucket) found++;
  end
  from_slot(slot_before_tick(cyc + 8, 200));
  packet("bucket insert one", 0, f[0], 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_UDP_NEW, S_INS);
  packet("bucket insert two next slot", 1, f[1], 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_UDP_NEW, S_INS);
  host("bucket host insert next slot", `ARD_OP_INSERT, f[2], `ARD_ST_UDP_NEW, 5000, R_HOST,
       `ARD_CS_DONE, 0, `ARD_RULE_NONE, 0, 0, S_INS);
  packet("bucket hit one", 0, f[0], 0, 0, 0, 0, 8, check, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW);
  packet("bucket hit two", 1, f[1], 0, 0, 0, 0, 8, check, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW);
  packet("bucket hit three", 0, f[2], 0, 0, 0, 0, 8, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_UDP_NEW);
endtask

// An entry whose age reaches its timeout at a tick, next to another operation
task automatic expiry_at_tick();
  flow_t j = flow4(32'h0A000201, 16'd4000, 32'h0A000202, 16'd4001, `ARD_PROTO_UDP);
  flow_t k = flow4(32'h0A000203, 16'd4000, 32'h0A000204, 16'd4001, `ARD_PROTO_UDP);
  flow_t l = flow4(32'h0A000205, 16'd4000, 32'h0A000206, 16'd4001, `ARD_PROTO_UDP);
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  logic [`ARD_CLS_W-1:0] check = cls_of(1, `ARD_ACT_CHECK, R_CHECK);
  logic [`ARD_CLS_W-1:0] deny = cls_of(1, `ARD_ACT_DENY, R_DENY);
  int unsigned born;
  $display("smoke: expiry in the slot of a hit");

  // A hit at the last live microsecond refreshes the entry for the next slot
  packet("expiry j create", 0, j, 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW,
         S_INS);
  born = now_at(last_slot);
  from_slot(`ARD_TICK_CYCLES * (born + TMO_UDP_NEW + 1) - 2);
  packet("expiry j last live", 1, j, 0, 0, 0, 0, 8, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_UDP_NEW);
  packet("expiry j refreshed", 0, j, 0, 0, 0, 0, 8, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_UDP_NEW);

  // A denied hit does not refresh, so the next slot after the tick misses
  packet("expiry k create", 0, k, 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW,
         S_INS);
  born = now_at(last_slot);
  from_slot(`ARD_TICK_CYCLES * (born + TMO_UDP_NEW + 1) - 2);
  packet("expiry k denied hit", 1, k, 0, 0, 0, 0, 8, deny, 0, `ARD_RSN_DENY_RULE,
         `ARD_ST_UDP_NEW);
  packet("expiry k expired", 0, k, 0, 0, 0, 0, 8, check, 0, `ARD_RSN_NO_ENTRY, 0);

  // A query at the last live microsecond, a packet in the very next slot
  packet("expiry l create", 0, l, 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW,
         S_INS);
  born = now_at(last_slot);
  from_slot(`ARD_TICK_CYCLES * (born + TMO_UDP_NEW + 1) - 1);
  host("expiry l query", `ARD_OP_QUERY, l, 0, 0, 0, `ARD_CS_DONE, `ARD_ST_UDP_NEW, R_CREATE,
       TMO_UDP_NEW, TMO_UDP_NEW);
  packet("expiry l expired next slot", 0, l, 0, 0, 0, 0, 8, check, 0, `ARD_RSN_NO_ENTRY, 0);
  from_slot(0);
endtask

task automatic host_commands();
  flow_t m = flow4(32'h0A000301, 16'd3000, 32'h0A000302, 16'd443, `ARD_PROTO_TCP);
  flow_t u = flow4(32'h0A000303, 16'd3000, 32'h0A000304, 16'd443, `ARD_PROTO_UDP);
  logic [`ARD_CLS_W-1:0] check = cls_of(1, `ARD_ACT_CHECK, R_CHECK);
  int unsigned t0;
  $display("smoke: host insert, query and delete");
  from_slot(slot_before_tick(cyc + 8, 300));
  host("insert", `ARD_OP_INSERT, m, `ARD_ST_ESTABLISHED, 30000, R_HOST, `ARD_CS_DONE, 0,
       `ARD_RULE_NONE, 0, 0, S_INS);
  t0 = now_at(last_slot);
  host("query", `ARD_OP_QUERY, m, 0, 0, 0, `ARD_CS_DONE, `ARD_ST_ESTABLISHED, R_HOST, 0, 30000);
  packet("host flow from a", 0, m, F_ACK, 100, 200, 10, 0, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_ESTABLISHED);
  packet("host flow from b", 1, reverse(m), F_ACK, 200, 100, 10, 0, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_ESTABLISHED);
  host("insert again", `ARD_OP_INSERT, m, `ARD_ST_ESTABLISHED, 40000, R_HOST + 1,
       `ARD_CS_EXISTS, 0, `ARD_RULE_NONE, 0, 0);
  host("query again", `ARD_OP_QUERY, m, 0, 0, 0, `ARD_CS_DONE, `ARD_ST_ESTABLISHED, R_HOST + 1,
       0, 40000);
  host("delete", `ARD_OP_DELETE, m, 0, 0, 0, `ARD_CS_DONE, `ARD_ST_ESTABLISHED, R_HOST + 1, 0,
       40000, S_REM);
  host("query deleted", `ARD_OP_QUERY, m, 0, 0, 0, `ARD_CS_NOT_FOUND, 0, `ARD_RULE_NONE, 0, 0);
  packet("deleted flow", 0, m, F_ACK, 100, 200, 10, 0, check, 0, `ARD_RSN_NO_ENTRY, 0);
  host("insert bad state", `ARD_OP_INSERT, u, `ARD_ST_ESTABLISHED, 30000, R_HOST,
       `ARD_CS_BAD_CMD, 0, `ARD_RULE_NONE, 0, 0);
  host("insert bad timeout", `ARD_OP_INSERT, m, `ARD_ST_ESTABLISHED, 500, R_HOST,
       `ARD_CS_BAD_CMD, 0, `ARD_RULE_NONE, 0, 0);
  host("delete missing", `ARD_OP_DELETE, u, 0, 0, 0, `ARD_CS_NOT_FOUND, 0, `ARD_RULE_NONE, 0, 0);
  from_slot(0);
endtask

task automatic scan_expired();
  flow_t n = flow4(32'h0A000401, 16'd7000, 32'h0A000402, 16'd7001, `ARD_PROTO_UDP);
  logic [4*`ARD_FT_BKT_W-1:0] index = index_ref(n);
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  int removed_before;
  int unsigned born;
  $display("smoke: scanner removes an expired entry");
  packet("scan flow create", 0, n, 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW,
         S_INS);
  born = now_at(last_slot);
  from_slot(`ARD_TICK_CYCLES * (born + TMO_UDP_NEW + 2));
  idle(LAT + 4);
  removed_before = removed_entries;
  for (int t = 0; t < 4; t++) begin
    scan(index[t*`ARD_FT_BKT_W+:`ARD_FT_BKT_W] & (BUCKETS - 1));
  end
  idle(LAT + 4);
  if (removed_entries == removed_before) begin
    $error("smoke: no scan removed the expired entry");
    errors++;
  end
  host("query scanned", `ARD_OP_QUERY, n, 0, 0, 0, `ARD_CS_NOT_FOUND, 0, `ARD_RULE_NONE, 0, 0);
  from_slot(0);
endtask

// Small layouts only: fill every candidate of some keys
task automatic collision();
  flow_t f[40];
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  logic [`ARD_CLS_W-1:0] check = cls_of(1, `ARD_ACT_CHECK, R_CHECK);
  int count = 0;
  int first_seq;
  $display("smoke: all four candidates full");
  idle(LAT);
  first_seq = pseq[0];
  collect_outcomes = 1'b1;
  for (int i = 0; i < 40; i++) begin
    f[i] = flow4(32'h0A000501 + i, 16'd9000, 32'h0A000600, 16'd443, `ARD_PROTO_TCP);
    packet_any($sformatf("collision syn %0d", i), f[i], create);
  end
  idle(LAT + 4);
  collect_outcomes = 1'b0;
  for (int i = 0; i < 40; i++) begin
    bit was = inserted[(first_seq + i) % 128];
    if (was) count++;
    packet($sformatf("collision check %0d", i), 0, f[i], F_SYN, 100, 0, 100, 0, check, was,
           was ? `ARD_RSN_FWD_FLOW : `ARD_RSN_NO_ENTRY, was ? `ARD_ST_SYN_SENT : 0);
  end
  $display("smoke: %0d of 40 flows placed in %0d ways", count, 4 * BUCKETS * WAYS);
  if (count > 4 * BUCKETS * WAYS || count == 40 || collision_pulses == 0) begin
    $error("smoke: placement count %0d or collisions %0d out of range", count, collision_pulses);
    errors++;
  end
endtask

// Stale generations after a revalidating policy change
task automatic revalidation();
  flow_t p = flow4(32'h0A000701, 16'd1500, 32'h0A000702, 16'd1501, `ARD_PROTO_UDP);
  flow_t q = flow4(32'h0A000703, 16'd1500, 32'h0A000704, 16'd1501, `ARD_PROTO_UDP);
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  logic [`ARD_CLS_W-1:0] allow = cls_of(1, `ARD_ACT_ALLOW, R_ALLOW);
  $display("smoke: revalidation");
  packet("reval p create", 0, p, 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW,
         S_INS);
  packet("reval q create", 1, q, 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW,
         S_INS);
  idle(LAT + 4);
  policy_gen = 2'd1;
  packet("reval p revalidated", 0, p, 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_UDP_NEW);
  packet("reval q removed", 1, q, 0, 0, 0, 0, 8, allow, 0, `ARD_RSN_REVALIDATE, 0, S_REM);
  packet("reval p fresh", 0, p, 0, 0, 0, 0, 8, allow, 1, `ARD_RSN_FWD_RULE, `ARD_ST_UDP_NEW);
  packet("reval q gone", 1, q, 0, 0, 0, 0, 8, allow, 1, `ARD_RSN_FWD_RULE, 0);
  idle(LAT + 4);
  policy_gen = 2'd0;
endtask

// Random traffic on a small pool of flows, judged by the bound checker
int unsigned lcg = 32'h2545F491;

function automatic int unsigned draw(input int unsigned range);
  lcg = lcg * 32'd1103515245 + 32'd12345;
  return (lcg >> 8) % range;
endfunction

task automatic random_traffic(input int operations);
  flow_t pool[12];
  logic [31:0] next_seq[12][2];
  logic [1:0] actions[6] = '{
      `ARD_ACT_DENY,
      `ARD_ACT_ALLOW,
      `ARD_ACT_CREATE,
      `ARD_ACT_CREATE,
      `ARD_ACT_CHECK,
      `ARD_ACT_CHECK
  };
  bit sweep_owed = 1'b0;
  int unsigned sweep_next = 0;
  int unsigned sweep_written = 0;
  int unsigned pool_size = 12;
  int unsigned flip_slot = 0;
  bit reval_owed = 1'b0;
  if ($value$plusargs("seed=%d", lcg)) $display("smoke: random seed %0d", lcg);
  void'($value$plusargs("operations=%d", operations));
  $display("smoke: random traffic, %0d operations", operations);

  // Timeouts of a few microseconds, so that expiry meets ticks often
  idle(LAT + 4);
  for (int i = 0; i < `ARD_NUM_TIMEOUTS; i++) timeouts[32*i+:32] = 32'(draw(5));
  policy_valid = 2'b11;
  for (int i = 0; i < 12; i++) begin
    pool[i] = flow4(32'h0A000800 + i % 5, 16'(1000 + i), 32'h0A000900 + i % 3, 16'd80,
                    i % 4 == 0 ? `ARD_PROTO_UDP : `ARD_PROTO_TCP);
    next_seq[i][0] = 32'h1000_0000 * i + 32'hFFFF_F000;
    next_seq[i][1] = 32'h0800_0000 * i + 32'h7FFF_F000;
  end
  for (int n = 0; n < operations; n++) begin
    int unsigned what = draw(100);
    int unsigned pick;
    bit side = draw(2);
    flow_t f;
    // Stretches of few flows give many same-key neighbours
    if (n % 2000 == 0) pool_size = n % 4000 == 0 ? 12 : 3;
    pick = draw(pool_size);
    f = side ? reverse(pool[pick]) : pool[pick];
    if (what < 70) begin
      logic [`ARD_OPB_W-1:0] op = '0;
      logic [`ARD_KEY_W-1:0] key = '0;
      expect_t e = blank_expect("random packet");
      bit port = draw(2);
      int unsigned kind = draw(100);
      logic [7:0] flags = kind < 6 ? F_SYN : kind < 12 ? F_SYN | F_ACK : kind < 16 ?
          F_FIN | F_ACK : kind < 18 ? F_RST : kind < 20 ? F_RST | F_ACK : F_ACK;
      logic [15:0] paylen = flags[1] ? 16'd0 : 16'(draw(1500));
      logic [31:0] seq_no = next_seq[pick][side];
      if (draw(16) == 0) seq_no = seq_no + draw(200000) - 100000;
      `ARD_KEY_FAM(key) = f.fam;
      `ARD_KEY_SRC(key) = f.src;
      `ARD_KEY_DST(key) = f.dst;
      `ARD_KEY_SPORT(key) = f.sport;
      `ARD_KEY_DPORT(key) = f.dport;
      `ARD_KEY_PROTO(key) = f.proto;
      `ARD_KEY_FLAGS(key) = flags;
      `ARD_KEY_SEQ(key) = seq_no;
      `ARD_KEY_ACK(key) = next_seq[pick][!side] - draw(3);
      `ARD_KEY_WIN(key) = 16'(draw(65536));
      `ARD_KEY_WSOK(key) = draw(2);
      `ARD_KEY_WSCALE(key) = 4'(draw(15));
      `ARD_KEY_PAYLEN(key) = paylen;
      `ARD_KEY_PSEQ(key) = pseq[port];
      `ARD_OPB_KIND(op) = `ARD_OP_PKT;
      `ARD_OPB_PORT(op) = port;
      `ARD_OPB_KEY(op) = key;
      e.pkt = 1'b1;
      e.free = 1'b1;
      pseq[port]++;
      next_seq[pick][side] = seq_no + paylen + flags[0] + flags[1];
      issue(op, port ? `ARD_SLOT_PORT1 : `ARD_SLOT_PORT0, f, 1'b1,
            cls_of(1, actions[draw(6)], 13'(20 + draw(3))), e);
    end else if (what < 80) begin
      logic [`ARD_OPB_W-1:0] op = '0;
      logic [`ARD_KEY_W-1:0] key = '0;
      logic [`ARD_OP_W-1:0] kinds[3] = '{`ARD_OP_INSERT, `ARD_OP_QUERY, `ARD_OP_DELETE};
      expect_t e = blank_expect("random host command");
      `ARD_KEY_FAM(key) = f.fam;
      `ARD_KEY_SRC(key) = f.src;
      `ARD_KEY_DST(key) = f.dst;
      `ARD_KEY_SPORT(key) = f.sport;
      `ARD_KEY_DPORT(key) = f.dport;
      `ARD_KEY_PROTO(key) = f.proto;
      `ARD_OPB_KIND(op) = kinds[draw(3)];
      `ARD_OPB_HSTATE(op) = f.proto == `ARD_PROTO_UDP ? `ARD_ST_UDP_NEW : 4'(1 + draw(5));
      `ARD_OPB_HTMO(op) = 32'(1000 + draw(100));
      `ARD_OPB_HRULE(op) = 13'(30 + draw(3));
      `ARD_OPB_KEY(op) = key;
      e.host = 1'b1;
      e.free = 1'b1;
      issue(op, `ARD_SLOT_MAINT, f, 1'b1, '0, e);
    end else if (what < 95 || (sweep_owed && what < 98)) begin
      // A flush is followed by a full sweep in index order before the next one
      if (sweep_owed) begin
        scan(`ARD_FT_BKT_W'(sweep_next));
        sweep_next++;
        if (sweep_next == BUCKETS) begin
          sweep_owed = 1'b0;
          sweep_written = last_slot + LAT;
        end
        if (!sweep_owed && reval_owed && cyc > sweep_written) reval_owed = 1'b0;
      end else begin
        scan(`ARD_FT_BKT_W'(draw(BUCKETS)));
      end
    end else if (what == 96 && cyc > flip_slot + LAT && !(SMALL && reval_owed)) begin
      // Commit: set the shadow bank's generation, then flip the epoch between two slots
      bit revalidate = SMALL && draw(2);
      policy_gen[!epoch*`ARD_GEN_W+:`ARD_GEN_W] = policy_gen[epoch*`ARD_GEN_W+:`ARD_GEN_W] +
          `ARD_GEN_W'(revalidate);
      epoch = !epoch;
      flip_slot = cyc + 2;
      if (revalidate) begin
        reval_owed = 1'b1;
        sweep_owed = 1'b1;
        sweep_next = 0;
      end
    end else if (SMALL && !sweep_owed && cyc > sweep_written && what < 96) begin
      // Flip the flush stamps between two slots, with older operations still in flight
      fmark = !fmark;
      frule = 13'(20 + draw(3));
      sweep_owed = 1'b1;
      sweep_next = 0;
    end else begin
      idle(draw(8));
      if (reval_owed && !sweep_owed && cyc > sweep_written) reval_owed = 1'b0;
    end
  end
  idle(LAT + 4);
endtask

// Responders of a flow from an older generation keep its last-seen time, next to other hits
task automatic stale_responders();
  flow_t e = flow4(32'h0A000A01, 16'd2500, 32'h0A000A02, 16'd2501, `ARD_PROTO_UDP);
  flow_t f = flow4(32'h0A000A03, 16'd2500, 32'h0A000A04, 16'd2501, `ARD_PROTO_UDP);
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  logic [`ARD_CLS_W-1:0] check = cls_of(1, `ARD_ACT_CHECK, R_CHECK);
  logic [32*`ARD_NUM_TIMEOUTS-1:0] saved = timeouts;
  int unsigned born;
  $display("smoke: responders of an older generation");
  idle(LAT + 4);
  timeouts[32*(`ARD_ST_UDP_NEW-1)+:32] = 32'd10;
  timeouts[32*(`ARD_ST_UDP_REPLIED-1)+:32] = 32'd2;
  policy_valid = 2'b11;
  policy_gen = {2'd1, 2'd0};
  epoch = 1'b0;

  // The originator refreshes, then a responder of the new bank replies in the next slot
  packet("stale e create", 0, e, 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW,
         S_INS);
  born = now_at(last_slot);
  from_slot(`ARD_TICK_CYCLES * (born + 5) + 30);
  packet("stale e refresh", 0, e, 0, 0, 0, 0, 8, check, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW);
  epoch = 1'b1;
  packet("stale e responder next slot", 1, reverse(e), 0, 0, 0, 0, 8, check, 1,
         `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_REPLIED);
  host("stale e query next slot", `ARD_OP_QUERY, e, 0, 0, 0, `ARD_CS_DONE, `ARD_ST_UDP_REPLIED,
       R_CREATE, 0, 2);

  // Two responders without refresh, the first setting the timeout, then a tick
  packet("stale f create", 0, f, 0, 0, 0, 0, 8, create, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_NEW,
         S_INS);
  born = now_at(last_slot);
  idle(LAT + 4);
  policy_gen = {2'd1, 2'd2};
  from_slot(`ARD_TICK_CYCLES * (born + 3) - 3);
  epoch = 1'b0;
  packet("stale f responder", 0, reverse(f), 0, 0, 0, 0, 8, check, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_UDP_REPLIED);
  packet("stale f responder next slot", 1, reverse(f), 0, 0, 0, 0, 8, check, 1,
         `ARD_RSN_FWD_FLOW, `ARD_ST_UDP_REPLIED);
  packet("stale f after the tick", 0, f, 0, 0, 0, 0, 8, check, 0, `ARD_RSN_NO_ENTRY, 0);

  idle(LAT + 4);
  timeouts = saved;
  policy_valid = 2'b01;
  policy_gen = '0;
  epoch = 1'b0;
  from_slot(0);
endtask

// Reset with operations in flight, then an operation in the first cycle after it
task automatic reset_in_traffic();
  flow_t g = flow4(32'h0A000B01, 16'd3100, 32'h0A000B02, 16'd3101, `ARD_PROTO_TCP);
  flow_t h = flow4(32'h0A000B03, 16'd3100, 32'h0A000B04, 16'd3101, `ARD_PROTO_TCP);
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  logic [`ARD_OPB_W-1:0] op = '0;
  logic [`ARD_KEY_W-1:0] key = '0;
  expect_t e = blank_expect("first cycle after reset");
  bit early_access;
  $display("smoke: reset with operations in flight");
  for (int i = 0; i < 6; i++) begin
    packet_any($sformatf("before reset %0d", i), flow4(32'h0A000C00 + i, 16'd1, 32'h0A000D00,
                                                          16'd2, `ARD_PROTO_TCP), create);
  end
  idle(12);
  aresetn = 1'b0;
  expect_at.delete();
  op_at.delete();
  cls_at.delete();
  flow_at.delete();
  booked = 0;
  repeat (4) @(negedge clk);

  // The hashed operation meets the flow table before or after its init sweep
  early_access = BUCKETS < CLS_LAT;
  `ARD_KEY_FAM(key) = g.fam;
  `ARD_KEY_SRC(key) = g.src;
  `ARD_KEY_DST(key) = g.dst;
  `ARD_KEY_SPORT(key) = g.sport;
  `ARD_KEY_DPORT(key) = g.dport;
  `ARD_KEY_PROTO(key) = g.proto;
  `ARD_KEY_FLAGS(key) = F_SYN;
  `ARD_KEY_WIN(key) = 16'd100;
  `ARD_KEY_PSEQ(key) = pseq[0];
  `ARD_OPB_KIND(op) = `ARD_OP_PKT;
  `ARD_OPB_NOW(op) = now_at(cyc + 1);
  `ARD_OPB_FRULE(op) = frule;
  `ARD_OPB_FMARK(op) = fmark;
  `ARD_OPB_KEY(op) = key;
  e.pkt = 1'b1;
  e.seq = pseq[0][`ARD_SEQ_W-1:0];
  e.fwd = early_access;
  e.reason = early_access ? `ARD_RSN_FWD_FLOW : `ARD_RSN_NO_POLICY;
  e.rule = early_access ? R_CREATE : `ARD_RULE_NONE;
  e.state = early_access ? `ARD_ST_SYN_SENT : `ARD_ST_NONE;
  e.stat_mask = '1;
  e.stat_value = early_access ? S_INS : '0;
  pseq[0]++;
  direct_drive = 1'b1;
  aresetn = 1'b1;
  op_valid = 1'b1;
  op_data = op;
  cls_at[cyc+CLS_LAT] = {1'b1, create};
  flow_at[cyc+CLS_LAT] = g;
  expect_at[cyc+LAT] = e;
  @(negedge clk);
  op_valid = 1'b0;
  direct_drive = 1'b0;
  while (!init_done) @(negedge clk);
  $display("smoke: init sweep done again at cycle %0d", cyc);
  packet("after the new init", 0, h, F_SYN, 1, 0, 100, 0, create, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_SYN_SENT, S_INS);
  idle(LAT + 4);
endtask

// SYN proxy, with the expected frames worked from the exchange and frame tables
localparam logic [`ARD_RULE_W-1:0] R_PROXY = 14;
localparam logic [`ARD_STAT_N-1:0] S_CK_SENT = `ARD_STAT_N'(1) << `ARD_STAT_COOKIE_SENT;
localparam logic [`ARD_STAT_N-1:0] S_CK_VALID = `ARD_STAT_N'(1) << `ARD_STAT_COOKIE_VALID;
localparam logic [`ARD_STAT_N-1:0] S_CK_BAD = `ARD_STAT_N'(1) << `ARD_STAT_COOKIE_BAD;
localparam logic [`ARD_STAT_N-1:0] S_RST_SENT = `ARD_STAT_N'(1) << `ARD_STAT_PX_RST_SENT;
localparam logic [`ARD_STAT_N-1:0] S_RST_SUPP = `ARD_STAT_N'(1) << `ARD_STAT_PX_RST_SUPP;
localparam logic [`ARD_STAT_N-1:0] S_ESTAB = `ARD_STAT_N'(1) << `ARD_STAT_PX_ESTAB;
localparam logic [`ARD_STAT_N-1:0] S_WS = `ARD_STAT_N'(1) << `ARD_STAT_WS_MISMATCH;
localparam logic [15:0] ADV_MSS = 16'd1460;
localparam logic [3:0] ADV_WS = 4'd7;
localparam logic [15:0] MSS_CLASS[4] = '{16'd536, 16'd1220, 16'd1440, 16'd1460};
localparam logic [7:0] L4_OFFSET = 8'd34;

function automatic logic [`ARD_CKR_W-1:0] cookie_of(input logic [31:0] cookie, input bit ok);
  logic [`ARD_CKR_W-1:0] c = '0;
  c[`ARD_CKR_COOKIE_LSB+:32] = cookie;
  c[`ARD_CKR_OK_LSB] = ok;
  c[`ARD_CKR_KEYED_LSB] = 1'b1;
  c[`ARD_CKR_MSS_LSB+:16] = MSS_CLASS[cookie[5:4]];
  c[`ARD_CKR_WS_LSB+:4] = cookie[3:0];
  return c;
endfunction

function automatic logic [`ARD_DS_W-1:0] desc_of(
    input logic [2:0] kind, input flow_t f, input logic [31:0] seq_a, input logic [31:0] ack_a,
    input logic [15:0] win_a, input logic [31:0] seq_b, input logic [31:0] ack_b,
    input logic [15:0] win_b, input logic [15:0] mss = 0, input logic [3:0] ws = 15,
    input logic [1:0] vlans = 0);
  logic [`ARD_DS_W-1:0] d = '0;
  d[`ARD_DS_KIND_LSB+:3] = kind;
  d[`ARD_DS_FAM_LSB] = f.fam;
  d[`ARD_DS_NVLAN_LSB+:2] = vlans;
  d[`ARD_DS_SRC_LSB+:128] = f.src;
  d[`ARD_DS_DST_LSB+:128] = f.dst;
  d[`ARD_DS_SPORT_LSB+:16] = f.sport;
  d[`ARD_DS_DPORT_LSB+:16] = f.dport;
  d[`ARD_DS_SEQA_LSB+:32] = seq_a;
  d[`ARD_DS_ACKA_LSB+:32] = ack_a;
  d[`ARD_DS_WINA_LSB+:16] = win_a;
  d[`ARD_DS_SEQB_LSB+:32] = seq_b;
  d[`ARD_DS_ACKB_LSB+:32] = ack_b;
  d[`ARD_DS_WINB_LSB+:16] = win_b;
  d[`ARD_DS_MSS_LSB+:16] = mss;
  d[`ARD_DS_WS_LSB+:4] = ws;
  return d;
endfunction

// Incremental checksum update, one's complement over the 16-bit halves
function automatic logic [15:0] csum_update(input logic [15:0] checksum, input logic [31:0] old,
                                            input logic [31:0] new_value);
  logic [15:0] not_checksum = ~checksum;
  logic [15:0] not_high = ~old[31:16];
  logic [15:0] not_low = ~old[15:0];
  int unsigned sum = 32'(not_checksum) + 32'(not_high) + 32'(not_low) +
      32'(new_value[31:16]) + 32'(new_value[15:0]);
  while (sum > 32'hFFFF) sum = (sum & 32'hFFFF) + (sum >> 16);
  return ~sum[15:0];
endfunction

task automatic expect_frame(input logic [`ARD_CKR_W-1:0] cookie, input bit has_cookie,
                            input logic [`ARD_DS_W-1:0] desc);
  px_cookie = cookie;
  px_cookie_set = has_cookie;
  px_next = 1'b1;
  px_mark = desc != '0;
  px_desc = desc;
  px_vd = '0;
endtask

task automatic expect_xlate(input logic [`ARD_CKR_W-1:0] cookie, input bit client,
                            input logic [31:0] old, input logic [31:0] new_value);
  px_cookie = cookie;
  px_cookie_set = cookie != '0;
  px_next = 1'b1;
  px_xlate = 1'b1;
  px_desc = '0;
  px_vd = '0;
  px_vd[`ARD_VD_XLATE_LSB] = 1'b1;
  px_vd[`ARD_VD_XSEL_LSB] = client;
  px_vd[`ARD_VD_XOFF_LSB+:8] = L4_OFFSET;
  px_vd[`ARD_VD_XVAL_LSB+:32] = new_value;
  px_vd[`ARD_VD_XCSUM_LSB+:16] = csum_update(px_csum, old, new_value);
endtask

task automatic proxy_exchange();
  flow_t c = flow4(32'h0A090001, 16'd40000, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  flow_t s = reverse(c);
  flow_t bad = flow4(32'h0A090003, 16'd40001, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  flow_t c3 = flow4(32'h0A090004, 16'd40002, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  flow_t c4 = flow4(32'h0A090005, 16'd40003, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  flow_t c5 = flow4(32'h0A090006, 16'd40004, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  flow_t c6 = flow4(32'h0A090007, 16'd40005, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  flow_t c7 = flow4(32'h0A090008, 16'd40006, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  flow_t c8 = flow4(32'h0A09000A, 16'd40008, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  flow_t u = flow4(32'h0A090009, 16'd40007, 32'h0A090002, 16'd53, `ARD_PROTO_UDP);
  logic [`ARD_CLS_W-1:0] proxy = cls_of(1, `ARD_ACT_PROXY, R_PROXY);
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  logic [`ARD_CLS_W-1:0] allow = cls_of(1, `ARD_ACT_ALLOW, R_ALLOW);
  logic [`ARD_CLS_W-1:0] deny = cls_of(1, `ARD_ACT_DENY, R_DENY);
  logic [31:0] c1 = 32'hC0FFEE37;
  logic [31:0] c3c = 32'hABCD0017;
  logic [31:0] c4c = 32'h55550007;
  logic [31:0] c5c = 32'h66660007;
  logic [31:0] c8c = 32'hABCE0017;
  logic [31:0] delta = 32'd900000 - c1;
  $display("smoke: SYN proxy exchange");
  px_l4off = L4_OFFSET;
  px_csum = 16'h1C46;

  // Cookie, bad cookies under the RST gap, and the connection to the server
  expect_frame(cookie_of(c1, 0), 1, desc_of(`ARD_DK_COOKIE, c, c1, 1001, 0, 0, 0, 0, ADV_MSS,
                                            ADV_WS));
  packet("proxy syn", 0, c, F_SYN, 1000, 0, 64240, 0, proxy, 0, `ARD_RSN_PROXY, 0, S_CK_SENT,
         .wsok(1), .wscale(7));
  expect_frame(cookie_of(32'h12345678, 0), 1, desc_of(`ARD_DK_RST_REPLY, bad, 32'h12345679, 0,
                                                      0, 0, 0, 0));
  packet("bad cookie", 0, bad, F_ACK, 5000, 32'h12345679, 100, 0, proxy, 0, `ARD_RSN_COOKIE, 0,
         S_CK_BAD | S_RST_SENT);
  expect_frame(cookie_of(32'h12345678, 0), 1, '0);
  packet("bad cookie in the gap", 0, bad, F_ACK, 5000, 32'h12345679, 100, 0, proxy, 0,
         `ARD_RSN_COOKIE, 0, S_CK_BAD | S_RST_SUPP);
  expect_frame('0, 0, '0);
  packet("reset on a miss", 0, bad, F_RST, 5000, 0, 0, 0, proxy, 0, `ARD_RSN_NO_ENTRY, 0);
  expect_frame(cookie_of(c1, 1), 1, desc_of(`ARD_DK_SYN, c, 0, 0, 0, 1000, 0, 502, 1460, 7));
  packet("cookie ack", 0, c, F_ACK, 1001, c1 + 1, 502, 0, proxy, 0, `ARD_RSN_PROXY,
         `ARD_ST_PROXY_SYN_SENT, S_INS | S_CK_VALID);
  expect_frame(cookie_of(c1, 1), 1, '0);
  packet("cookie ack again next slot", 1, c, F_ACK, 1001, c1 + 1, 502, 0, proxy, 0,
         `ARD_RSN_PROXY, `ARD_ST_PROXY_SYN_SENT);
  idle(LAT);
  resend = 0;
  expect_frame(cookie_of(c1, 1), 1, desc_of(`ARD_DK_SYN, c, 0, 0, 0, 1000, 0, 502, 1460, 7));
  packet("cookie ack resent", 0, c, F_ACK, 1001, c1 + 1, 502, 0, proxy, 0, `ARD_RSN_PROXY,
         `ARD_ST_PROXY_SYN_SENT);
  idle(LAT);
  resend = 32'd1000000;
  expect_frame(cookie_of(c1, 1), 1, '0);
  packet("client data before the server", 0, c, F_ACK, 1001, c1 + 1, 502, 10, proxy, 0,
         `ARD_RSN_PROXY, `ARD_ST_PROXY_SYN_SENT);
  expect_frame('0, 0, '0);
  packet("server ack alone", 1, s, F_ACK, 900000, 1001, 29200, 0, proxy, 0, `ARD_RSN_PROXY,
         `ARD_ST_PROXY_SYN_SENT);
  expect_frame('0, 0, desc_of(`ARD_DK_ESTAB, s, 1001, 900001, 502, c1 + 1, 1001, 228));
  packet("server syn+ack", 1, s, F_SYN | F_ACK, 900000, 1001, 29200, 0, proxy, 0,
         `ARD_RSN_PROXY, `ARD_ST_ESTABLISHED, S_ESTAB | S_WS, .wsok(1), .wscale(9));

  // Translated connection
  expect_xlate(cookie_of(c1 + 1, 0), 1, c1 + 1, 900001);
  packet("client data two slots on", 0, c, F_ACK, 1001, c1 + 1, 502, 100, proxy, 1,
         `ARD_RSN_FWD_FLOW, `ARD_ST_ESTABLISHED);
  expect_xlate('0, 0, 900001, c1 + 1);
  packet("server data", 1, s, F_ACK, 900001, 1101, 229, 50, proxy, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_ESTABLISHED);
  expect_frame('0, 0, desc_of(`ARD_DK_ESTAB, s, 1101, 900001, 502, c1 + 1, 1101, 228));
  packet("server syn+ack again", 1, s, F_SYN | F_ACK, 900000, 1001, 29200, 0, proxy, 0,
         `ARD_RSN_PROXY, `ARD_ST_ESTABLISHED, 0, .wsok(1), .wscale(9));
  expect_xlate(cookie_of(c1 + 1, 0), 1, c1 + 51, 900051);
  packet("client ack under allow", 0, c, F_ACK, 1101, c1 + 51, 502, 0, allow, 1,
         `ARD_RSN_FWD_RULE, `ARD_ST_ESTABLISHED);
  expect_frame(cookie_of(c1 + 1, 0), 1, '0);
  packet("client under deny", 0, c, F_ACK, 1101, c1 + 51, 502, 0, deny, 0, `ARD_RSN_DENY_RULE,
         `ARD_ST_ESTABLISHED);
  host("insert keeps the proxy", `ARD_OP_INSERT, c, `ARD_ST_ESTABLISHED, 5000000, R_HOST,
       `ARD_CS_EXISTS, 0, `ARD_RULE_NONE, 0, 0);
  expect_xlate('0, 0, 900051, c1 + 51);
  packet("server data after the insert", 1, s, F_ACK, 900051, 1101, 229, 0, proxy, 1,
         `ARD_RSN_FWD_FLOW, `ARD_ST_ESTABLISHED);

  // Client data in the slot right behind the server's SYN+ACK
  expect_frame(cookie_of(c3c, 1), 1, desc_of(`ARD_DK_SYN, c3, 0, 0, 0, 7000, 0, 1000, 1220, 7));
  packet("second cookie ack", 0, c3, F_ACK, 7001, c3c + 1, 1000, 0, proxy, 0, `ARD_RSN_PROXY,
         `ARD_ST_PROXY_SYN_SENT, S_INS | S_CK_VALID);
  idle(LAT);
  expect_frame('0, 0, desc_of(`ARD_DK_ESTAB, reverse(c3), 7001, 500001, 1000, c3c + 1, 7001, 7));
  packet("second server syn+ack", 0, reverse(c3), F_SYN | F_ACK, 500000, 7001, 1000, 0, proxy, 0,
         `ARD_RSN_PROXY, `ARD_ST_ESTABLISHED, S_ESTAB | S_WS);
  expect_xlate(cookie_of(c3c + 1, 0), 1, c3c + 1, 500001);
  packet("client data next slot", 1, c3, F_ACK, 7001, c3c + 1, 1000, 20, proxy, 1,
         `ARD_RSN_FWD_FLOW, `ARD_ST_ESTABLISHED);

  // Server and client resets while the proxy waits
  expect_frame(cookie_of(c4c, 1), 1, desc_of(`ARD_DK_SYN, c4, 0, 0, 0, 8000, 0, 300, 536, 7));
  packet("third cookie ack", 0, c4, F_ACK, 8001, c4c + 1, 300, 0, proxy, 0, `ARD_RSN_PROXY,
         `ARD_ST_PROXY_SYN_SENT, S_INS | S_CK_VALID);
  expect_frame('0, 0, desc_of(`ARD_DK_RST_FWD, reverse(c4), 0, 0, 0, c4c + 1, 0, 0));
  packet("server reset", 1, reverse(c4), F_RST | F_ACK, 0, 8001, 0, 0, proxy, 0, `ARD_RSN_PROXY,
         0, S_REM | S_RST_SENT);
  expect_frame(cookie_of(c5c, 1), 1, desc_of(`ARD_DK_SYN, c5, 0, 0, 0, 9000, 0, 300, 536, 7));
  packet("fourth cookie ack", 0, c5, F_ACK, 9001, c5c + 1, 300, 0, proxy, 0, `ARD_RSN_PROXY,
         `ARD_ST_PROXY_SYN_SENT, S_INS | S_CK_VALID);
  expect_frame('0, 0, '0);
  packet("client reset", 0, c5, F_RST, 9001, 0, 0, 0, proxy, 0, `ARD_RSN_PROXY, 0, S_REM);

  // Server SYN+ACK after a host insert of SYN_RECV
  expect_frame(cookie_of(c8c, 1), 1, desc_of(`ARD_DK_SYN, c8, 0, 0, 0, 6000, 0, 1000, 1220, 7));
  packet("fifth cookie ack", 0, c8, F_ACK, 6001, c8c + 1, 1000, 0, proxy, 0, `ARD_RSN_PROXY,
         `ARD_ST_PROXY_SYN_SENT, S_INS | S_CK_VALID);
  idle(LAT);
  expect_frame('0, 0, desc_of(`ARD_DK_ESTAB, reverse(c8), 6001, 600001, 1000, c8c + 1, 6001, 7));
  packet("fifth server syn+ack", 1, reverse(c8), F_SYN | F_ACK, 600000, 6001, 1000, 0, proxy, 0,
         `ARD_RSN_PROXY, `ARD_ST_ESTABLISHED, S_ESTAB | S_WS);
  host("insert syn_recv on a proxied entry", `ARD_OP_INSERT, c8, `ARD_ST_SYN_RECV, 5000000,
       R_HOST, `ARD_CS_EXISTS, 0, `ARD_RULE_NONE, 0, 0);
  expect_xlate('0, 0, 600000, c8c);
  packet("server syn+ack in syn_recv", 1, reverse(c8), F_SYN | F_ACK, 600000, 6001, 1000, 0,
         proxy, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_SYN_RECV);

  // A valid cookie that meets CREATE gets an RST once the gap has passed
  idle(500);
  expect_frame(cookie_of(32'h77770007, 1), 1, desc_of(`ARD_DK_RST_REPLY, c6, 32'h77770008, 0, 0,
                                                      0, 0, 0));
  packet("valid cookie under create", 0, c6, F_ACK, 100, 32'h77770008, 100, 0, create, 0,
         `ARD_RSN_NO_ENTRY, 0, S_RST_SENT);

  // No key yet, so PROXY denies
  idle(LAT);
  keyed = 1'b0;
  expect_frame('0, 0, '0);
  packet("proxy before a key", 0, c7, F_SYN, 50, 0, 100, 0, proxy, 0, `ARD_RSN_DENY_RULE, 0);
  idle(LAT);
  keyed = 1'b1;

  // A closed entry gives way to a cookie, and UDP is created
  host("closed entry", `ARD_OP_INSERT, c7, `ARD_ST_CLOSED, 30000, R_HOST, `ARD_CS_DONE, 0,
       `ARD_RULE_NONE, 0, 0, S_INS);
  expect_frame(cookie_of(32'h88880000 | 32'h3F, 0), 1, desc_of(`ARD_DK_COOKIE, c7, 32'h8888003F,
                                                               51, 0, 0, 0, 0, ADV_MSS, 15));
  packet("syn on a closed entry", 0, c7, F_SYN, 50, 0, 100, 0, proxy, 0, `ARD_RSN_PROXY, 0,
         S_REM | S_CK_SENT);
  packet("udp under proxy", 0, u, 8'h00, 0, 0, 0, 0, proxy, 1, `ARD_RSN_FWD_FLOW,
         `ARD_ST_UDP_NEW, S_INS);

  // Without a gap every cookie RST is sent, with the trigger's VLAN tags
  idle(LAT);
  rst_gap = 16'd0;
  px_vlans = 2'd2;
  expect_frame(cookie_of(32'h12345678, 0), 1, desc_of(`ARD_DK_RST_REPLY, bad, 32'h12345679, 0,
                                                      0, 0, 0, 0, 0, 15, 2));
  packet("bad cookie without a gap", 0, bad, F_ACK, 5000, 32'h12345679, 100, 0, proxy, 0,
         `ARD_RSN_COOKIE, 0, S_CK_BAD | S_RST_SENT);
  expect_frame(cookie_of(32'h12345678, 0), 1, desc_of(`ARD_DK_RST_REPLY, bad, 32'h12345679, 0,
                                                      0, 0, 0, 0, 0, 15, 2));
  packet("bad cookie right after", 1, bad, F_ACK, 5000, 32'h12345679, 100, 0, proxy, 0,
         `ARD_RSN_COOKIE, 0, S_CK_BAD | S_RST_SENT);
  px_vlans = 2'd0;
  idle(LAT);
  rst_gap = 16'd450;

  // A revalidating commit keeps a proxied flow under PROXY and removes one under ALLOW
  idle(LAT + 4);
  policy_gen = 2'd1;
  expect_xlate(cookie_of(c3c, 0), 1, c3c + 1, 500001);
  packet("proxied flow revalidated", 0, c3, F_ACK, 7021, c3c + 1, 1000, 0, proxy, 1,
         `ARD_RSN_FWD_FLOW, `ARD_ST_ESTABLISHED);
  expect_frame(cookie_of(c1, 0), 1, '0);
  packet("proxied flow removed under allow", 0, c, F_ACK, 1101, c1 + 51, 502, 0, allow, 0,
         `ARD_RSN_REVALIDATE, 0, S_REM);
  idle(LAT + 4);
  policy_gen = 2'd0;
  px_l4off = '0;
  px_csum = '0;
endtask

// Operations of one proxied flow in adjacent slots, each compared with the result that the
// same operations give one at a time
task automatic proxy_adjacent();
  flow_t c9 = flow4(32'h0A09000B, 16'd40009, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  flow_t c10 = flow4(32'h0A09000C, 16'd40010, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  flow_t c11 = flow4(32'h0A09000D, 16'd40011, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  logic [`ARD_CLS_W-1:0] proxy = cls_of(1, `ARD_ACT_PROXY, R_PROXY);
  logic [31:0] c9c = 32'hABD00017;
  logic [31:0] c10c = 32'hABD10017;
  logic [31:0] c11c = 32'hABD20017;
  flow_t c12 = flow4(32'h0A09000E, 16'd40012, 32'h0A090002, 16'd80, `ARD_PROTO_TCP);
  logic [31:0] c12c = 32'hABD30017;
  int unsigned seen_slot;
  int unsigned host_slot;
  logic [31:0] host_tmo;
  $display("smoke: proxied flow in adjacent slots");
  px_l4off = L4_OFFSET;
  px_csum = 16'h1C46;

  // The server's SYN+ACK right behind a cookie ACK with payload meets the client's END, SEQ
  $display("smoke: server SYN+ACK one slot behind a cookie ACK with payload");
  expect_frame(cookie_of(c9c, 1), 1, desc_of(`ARD_DK_SYN, c9, 0, 0, 0, 5000, 0, 1000, 1220, 7));
  packet("cookie ack with payload", 0, c9, F_ACK, 5001, c9c + 1, 1000, 10, proxy, 0,
         `ARD_RSN_PROXY, `ARD_ST_PROXY_SYN_SENT, S_INS | S_CK_VALID);
  expect_frame('0, 0, desc_of(`ARD_DK_ESTAB, reverse(c9), 5001, 400001, 1000, c9c + 1, 5001, 7));
  packet("server syn+ack right behind", 1, reverse(c9), F_SYN | F_ACK, 400000, 5001, 1000, 0,
         proxy, 0, `ARD_RSN_PROXY, `ARD_ST_ESTABLISHED, S_ESTAB | S_WS);
  idle(LAT);
  expect_frame(cookie_of(c12c, 1), 1, desc_of(`ARD_DK_SYN, c12, 0, 0, 0, 4000, 0, 1000, 1220, 7
                                              ));
  packet("cookie ack on port 1", 1, c12, F_ACK, 4001, c12c + 1, 1000, 0, proxy, 0,
         `ARD_RSN_PROXY, `ARD_ST_PROXY_SYN_SENT, S_INS | S_CK_VALID);
  expect_frame('0, 0, desc_of(`ARD_DK_ESTAB, reverse(c12), 4001, 100001, 1000, c12c + 1, 4001, 7));
  packet("server syn+ack two slots behind", 0, reverse(c12), F_SYN | F_ACK, 100000, 4001, 1000, 0,
         proxy, 0, `ARD_RSN_PROXY, `ARD_ST_ESTABLISHED, S_ESTAB | S_WS);
  expect_xlate(cookie_of(c12c + 1, 0), 1, c12c + 1, 100001);
  packet("client data behind them", 1, c12, F_ACK, 4001, c12c + 1, 1000, 20, proxy, 1,
         `ARD_RSN_FWD_FLOW, `ARD_ST_ESTABLISHED);
  idle(LAT);

  // A host insert shortens the timeout of a proxied entry to exactly its age. The server's
  // packet behind it keeps SEEN, because the generation is stale, and the packet three
  // behind that, one microsecond later, must find the entry expired.
  $display("smoke: host insert on a proxied entry, then a packet one microsecond on");
  expect_frame(cookie_of(c10c, 1), 1, desc_of(`ARD_DK_SYN, c10, 0, 0, 0, 3000, 0, 1000, 1220, 7
                                              ));
  packet("sixth cookie ack", 0, c10, F_ACK, 3001, c10c + 1, 1000, 0, proxy, 0, `ARD_RSN_PROXY,
         `ARD_ST_PROXY_SYN_SENT, S_INS | S_CK_VALID);
  idle(LAT);
  expect_frame('0, 0, desc_of(`ARD_DK_ESTAB, reverse(c10), 3001, 300001, 1000, c10c + 1, 3001, 7));
  packet("sixth server syn+ack", 1, reverse(c10), F_SYN | F_ACK, 300000, 3001, 1000, 0, proxy, 0,
         `ARD_RSN_PROXY, `ARD_ST_ESTABLISHED, S_ESTAB | S_WS);
  seen_slot = last_slot;
  host("long timeout on the proxied entry", `ARD_OP_INSERT, c10, `ARD_ST_ESTABLISHED, 5000000,
       R_HOST, `ARD_CS_EXISTS, 0, `ARD_RULE_NONE, 0, 0);
  idle(LAT + 4);
  policy_gen = 2'd1;
  host_slot = slot_before_tick(seen_slot + 1001 * `ARD_TICK_CYCLES, 4);
  host_tmo = now_at(host_slot) - now_at(seen_slot);
  $display("smoke: waiting %0d us for the entry to age", host_tmo);
  from_slot(host_slot);
  host("timeout cut to the age", `ARD_OP_INSERT, c10, `ARD_ST_ESTABLISHED, host_tmo, R_HOST,
       `ARD_CS_EXISTS, 0, `ARD_RULE_NONE, 0, 0);
  expect_xlate('0, 0, 300001, c10c + 1);
  packet("stale server packet behind the insert", 0, reverse(c10), F_ACK, 300001, 3001, 229, 0,
         proxy, 1, `ARD_RSN_FWD_FLOW, `ARD_ST_ESTABLISHED);
  expect_frame('0, 0, '0);
  packet("client packet after the timeout", 0, c10, 8'h00, 3001, 0, 1000, 0, proxy, 0,
         `ARD_RSN_NO_ENTRY, 0);
  if (last_slot != host_slot + 4 || now_at(last_slot) != now_at(host_slot) + 1) begin
    $error("smoke: the packet after the timeout took slot %0d, not %0d", last_slot,
           host_slot + 4);
    errors++;
  end
  idle(LAT + 4);
  policy_gen = 2'd0;

  // Server's SYN+ACK and client data in adjacent cycles, then server data in the next slot
  // of its port. The limit that the client's packet writes into the server's record is
  // translated by the delta that the server's SYN+ACK ahead of it made.
  $display("smoke: server and client packets in adjacent cycles, then server data");
  expect_frame(cookie_of(c11c, 1), 1, desc_of(`ARD_DK_SYN, c11, 0, 0, 0, 2000, 0, 1000, 1220, 7
                                              ));
  packet("seventh cookie ack", 0, c11, F_ACK, 2001, c11c + 1, 1000, 0, proxy, 0, `ARD_RSN_PROXY,
         `ARD_ST_PROXY_SYN_SENT, S_INS | S_CK_VALID);
  idle(LAT);
  expect_frame('0, 0, desc_of(`ARD_DK_ESTAB, reverse(c11), 2001, 200001, 1000, c11c + 1, 2001, 7));
  packet("seventh server syn+ack", 0, reverse(c11), F_SYN | F_ACK, 200000, 2001, 1000, 0, proxy,
         0, `ARD_RSN_PROXY, `ARD_ST_ESTABLISHED, S_ESTAB | S_WS);
  expect_xlate(cookie_of(c11c + 1, 0), 1, c11c + 1, 200001);
  packet("client data right behind", 1, c11, F_ACK, 2001, c11c + 1, 1000, 20, proxy, 1,
         `ARD_RSN_FWD_FLOW, `ARD_ST_ESTABLISHED);
  expect_xlate('0, 0, 200001, c11c + 1);
  packet("server data in the next slot", 0, reverse(c11), F_ACK, 200001, 2021, 229, 100, proxy,
         1, `ARD_RSN_FWD_FLOW, `ARD_ST_ESTABLISHED);
  idle(LAT + 4);
  px_l4off = '0;
  px_csum = '0;
endtask

// Small layouts only: a valid cookie ACK whose candidates are all taken
task automatic proxy_full_table();
  flow_t f[40];
  logic [`ARD_CLS_W-1:0] create = cls_of(1, `ARD_ACT_CREATE, R_CREATE);
  logic [`ARD_CLS_W-1:0] proxy = cls_of(1, `ARD_ACT_PROXY, R_PROXY);
  int first_seq;
  int pick = -1;
  $display("smoke: cookie ACK with every candidate full");

  // Fill the candidates with lone SYNs
  idle(LAT);
  first_seq = pseq[0];
  collect_outcomes = 1'b1;
  for (int i = 0; i < 40; i++) begin
    f[i] = flow4(32'h0A000701 + i, 16'd9100, 32'h0A000800, 16'd80, `ARD_PROTO_TCP);
    packet_any($sformatf("full table syn %0d", i), f[i], create);
  end
  idle(LAT + 4);
  collect_outcomes = 1'b0;
  for (int i = 0; i < 40 && pick < 0; i++) begin
    if (!inserted[(first_seq + i) % 128]) pick = i;
  end
  if (pick < 0) begin
    $error("smoke: every lone SYN was placed, so no key has its candidates full");
    errors++;
    return;
  end

  // Send the cookie ACK of a refused key
  $display("smoke: cookie ACK of full table syn %0d", pick);
  expect_frame(cookie_of(32'h99990007, 1), 1, '0);
  packet("cookie ack on a full table", 0, f[pick], F_ACK, 101, 32'h99990008, 100, 0, proxy, 0,
         `ARD_RSN_COLLISION, 0, S_COLL);
  host("query after the refused cookie ack", `ARD_OP_QUERY, f[pick], 0, 0, 0, `ARD_CS_NOT_FOUND,
       0, `ARD_RULE_NONE, 0, 0);
endtask

task automatic run_cases();
  rows_before_lookup();
  tcp_handshake_and_close();
  tcp_reset();
  udp_and_icmp();
  same_bucket_inserts();
  expiry_at_tick();
  host_commands();
  scan_expired();
  revalidation();
  stale_responders();
  proxy_exchange();
  proxy_adjacent();
  if (SMALL) begin
    collision();
    proxy_full_table();
  end else begin
    $display("smoke: the all-candidates-full cases run in the small layout only");
  end
  random_traffic(SMALL ? 6000 : 3000);
  reset_in_traffic();
endtask
