// RFC unit testbench

`include "ard_defs.vh"

module tb_rfc;

  localparam int LATENCY = `ARD_RFC_LAT;
  localparam int LABEL_LATENCY = `ARD_LBL_LAT;
  localparam int BANKS = 2;
  localparam int COUNTS = 4;
  localparam int RULE_W = `ARD_RFC_RULE_W;
  localparam int RESULT_W = 1 + `ARD_ACT_W + RULE_W;

  // Tables in host id order
  localparam int TABLES = 6;
  localparam int SPORT = 0;
  localparam int DPORT = 1;
  localparam int PROTO = 2;
  localparam int T1 = 3;
  localparam int T2 = 4;
  localparam int T3 = 5;
  localparam int DEPTH[TABLES] = '{
      `ARD_PH0_PORT_DEPTH,
      `ARD_PH0_PORT_DEPTH,
      `ARD_PH0_PROTO_DEPTH,
      `ARD_T1_DEPTH,
      `ARD_T2_DEPTH,
      `ARD_T3_DEPTH
  };

  typedef logic [`ARD_TBL_DATA_W-1:0] tbl_data_t;
  typedef bit [`ARD_EQID_W-1:0] eqid_t;

  typedef struct {
    bit                    epoch;
    bit [15:0]             sport;
    bit [15:0]             dport;
    bit [7:0]              proto;
    bit                    frag;
    bit [7:0]              flags;
    bit [`ARD_LABEL_W-1:0] src_label;
    bit [`ARD_LABEL_W-1:0] dst_label;
    bit                    src_uncovered;
    bit                    dst_uncovered;
    bit                    match;
    bit [`ARD_ACT_W-1:0]   action;
    bit [RULE_W-1:0]       rule;
  } packet_t;

  typedef struct {
    int unsigned cycle;
    packet_t     packet;
  } expect_t;

  typedef struct {
    int table_index;
    bit bank;
    int index;
  } entry_ref_t;

  logic                    aclk = 1'b0;
  logic                    aresetn = 1'b0;
  logic                    op_valid = 1'b0;
  logic [  `ARD_OPB_W-1:0] op_data = '0;
  logic                    lbl_valid = 1'b0;
  logic [`ARD_LABEL_W-1:0] src_label = '0;
  logic                    src_uncovered = 1'b0;
  logic [`ARD_LABEL_W-1:0] dst_label = '0;
  logic                    dst_uncovered = 1'b0;
  logic                    rfc_valid;
  logic                    rfc_match;
  logic [  `ARD_ACT_W-1:0] rfc_action;
  logic [            11:0] rfc_rule;

  tbl_port_if port (
      .aclk   (aclk),
      .aresetn(aresetn)
  );

  ard_rfc u_dut (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .op_valid     (op_valid),
      .op_data      (op_data),
      .lbl_valid    (lbl_valid),
      .src_label    (src_label),
      .src_uncovered(src_uncovered),
      .dst_label    (dst_label),
      .dst_uncovered(dst_uncovered),
      .tbl_req      (port.tbl_req),
      .tbl_we       (port.tbl_we),
      .tbl_bank     (port.tbl_bank),
      .tbl_id       (port.tbl_id),
      .tbl_addr     (port.tbl_addr),
      .tbl_wdata    (port.tbl_wdata[`ARD_EQID_W-1:0]),
      .tbl_ack      (port.tbl_ack),
      .tbl_rdata    (port.tbl_rdata),
      .rfc_valid    (rfc_valid),
      .rfc_match    (rfc_match),
      .rfc_action   (rfc_action),
      .rfc_rule     (rfc_rule)
  );

  always #1 aclk = ~aclk;

  // Reference contents: every entry written so far, and the count registers
  eqid_t entry[TABLES][BANKS][int];
  eqid_t count[BANKS][COUNTS];
  entry_ref_t writes[$];

  packet_t traffic[$];
  expect_t pending[$];
  expect_t labels[$];
  int unsigned cycle = 0;
  int reset_cycles = 4;
  int errors = 0;
  int checked = 0;
  int matched = 0;
  int forced = 0;
  int host_reads = 0;

  `include "random_op.svh"

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  function automatic int table_id(int table_index);
    return `ARD_T_PH0_SPORT + table_index;
  endfunction

  // Look an entry up, giving it a value to write if it has none yet
  function automatic eqid_t lookup(int table_index, bit bank, int index);
    if (!entry[table_index][bank].exists(index)) begin
      eqid_t value = eqid_t'($urandom());
      if (table_index == T3) value[`ARD_T3_MATCH_BIT] = $urandom_range(99) < 75;
      entry[table_index][bank][index] = value;
      writes.push_back('{table_index: table_index, bank: bank, index: index});
    end
    return entry[table_index][bank][index];
  endfunction

  function automatic bit [11:0] proto_index(packet_t packet);
    bit [2:0] flag_class = '0;
    if (packet.proto == `ARD_PROTO_TCP && !packet.frag) begin
      flag_class = {
        packet.flags[`ARD_TCP_RST], packet.flags[`ARD_TCP_ACK], packet.flags[`ARD_TCP_SYN]
      };
    end
    return {packet.frag, packet.proto, flag_class};
  endfunction

  // Expected result, straight from the index formulas
  function automatic void classify(ref packet_t packet);
    bit bank = packet.epoch;
    eqid_t sport_id = lookup(SPORT, bank, packet.sport);
    eqid_t dport_id = lookup(DPORT, bank, packet.dport);
    eqid_t proto_id = lookup(PROTO, bank, proto_index(packet));
    longint t1_index = ((longint'(sport_id) * count[bank][`ARD_BR_CNT_DPORT] + dport_id) *
        count[bank][`ARD_BR_CNT_PROTO] + proto_id) % (1 << 16);
    longint t2_index = (longint'(packet.src_label) * count[bank][`ARD_BR_CNT_DLABEL] +
        packet.dst_label) % (1 << 17);
    eqid_t t1_class = lookup(T1, bank, int'(t1_index));
    eqid_t t2_class = lookup(T2, bank, int'(t2_index));
    longint t3_index = (longint'(t1_class) * count[bank][`ARD_BR_CNT_T2] + t2_class) % (1 << 16);
    eqid_t word = lookup(T3, bank, int'(t3_index));
    packet.match  = word[`ARD_T3_MATCH_BIT] && !packet.src_uncovered && !packet.dst_uncovered;
    packet.action = packet.match ? word[`ARD_T3_ACT_LSB+:`ARD_ACT_W] : '0;
    packet.rule   = packet.match ? word[`ARD_T3_RULE_LSB+:RULE_W] : '0;
  endfunction

  // Results compare as {match, action, rule}
  function automatic void check_result(expect_t head);
    int unsigned age = cycle - head.cycle;
    bit [RESULT_W-1:0] seen = {rfc_match, rfc_action, rfc_rule};
    bit [RESULT_W-1:0] expected = {head.packet.match, head.packet.action, head.packet.rule};
    if (age != LATENCY)
      fail($sformatf("packet of cycle %0d: result after %0d cycles", head.cycle, age));
    if (seen != expected) begin
      fail($sformatf("packet of cycle %0d: result %h, expected %h", head.cycle, seen, expected));
    end
  endfunction

  // Slot rotation with the labels following each packet, as the label unit would
  always @(posedge aclk) begin
    expect_t head;
    packet_t packet;
    logic [`ARD_OPB_W-1:0] op;
    logic [`ARD_KEY_W-1:0] key;

    if (!aresetn) begin
      pending.delete();
      labels.delete();
    end else if (rfc_valid) begin
      if (pending.size() == 0) begin
        fail("rfc_valid with no packet in flight");
      end else begin
        head = pending.pop_front();
        checked++;
        matched += int'(head.packet.match);
        forced += int'(head.packet.src_uncovered || head.packet.dst_uncovered);
        check_result(head);
      end
    end else if (pending.size() != 0 && pending[0].cycle + LATENCY <= cycle) begin
      fail($sformatf("no result for the packet of cycle %0d", pending[0].cycle));
      void'(pending.pop_front());
    end

    // Label inputs carry junk between packets
    lbl_valid     <= 1'b0;
    src_label     <= `ARD_LABEL_W'($urandom());
    dst_label     <= `ARD_LABEL_W'($urandom());
    src_uncovered <= bit'($urandom_range(1));
    dst_uncovered <= bit'($urandom_range(1));
    if (labels.size() != 0 && labels[0].cycle == cycle + 1) begin
      head = labels.pop_front();
      lbl_valid     <= 1'b1;
      src_label     <= head.packet.src_label;
      dst_label     <= head.packet.dst_label;
      src_uncovered <= head.packet.src_uncovered;
      dst_uncovered <= head.packet.dst_uncovered;
    end

    op_valid <= 1'b0;
    if (reset_cycles != 0) begin
      aresetn <= 1'b0;
      reset_cycles--;
      pending.delete();
      labels.delete();
    end else begin
      aresetn <= 1'b1;
      if (cycle % 3 != 2) begin
        if (traffic.size() != 0) begin
          packet = traffic.pop_front();
          op = random_op(`ARD_OP_PKT);
          key = `ARD_OPB_KEY(op);
          `ARD_KEY_SPORT(key) = packet.sport;
          `ARD_KEY_DPORT(key) = packet.dport;
          `ARD_KEY_PROTO(key) = packet.proto;
          `ARD_KEY_FRAG(key) = packet.frag;
          `ARD_KEY_FLAGS(key) = packet.flags;
          `ARD_OPB_KEY(op) = key;
          `ARD_OPB_EPOCH(op) = packet.epoch;
          op_valid <= 1'b1;
          op_data  <= op;
          pending.push_back('{cycle: cycle + 1, packet: packet});
          labels.push_back('{cycle: cycle + 1 + LABEL_LATENCY, packet: packet});
        end
      end else if (bit'($urandom_range(1))) begin
        op_valid <= 1'b1;
        op_data  <= random_op(`ARD_OP_SCAN);
      end
    end
    cycle++;
  end

  // Small value pools, so that packets share table entries
  function automatic packet_t random_packet(bit epoch);
    packet_t packet;
    bit [7:0] protocols[5] = '{
        `ARD_PROTO_TCP,
        `ARD_PROTO_UDP,
        `ARD_PROTO_ICMP,
        `ARD_PROTO_ICMPV6,
        8'd47
    };
    packet.epoch = epoch;
    packet.sport = 16'($urandom_range(99)) * 16'd655;
    packet.dport = bit'($urandom_range(1)) ? 16'($urandom()) : 16'($urandom_range(1020, 1030));
    packet.proto = $urandom_range(99) < 90 ? protocols[$urandom_range(4)] : 8'($urandom());
    packet.frag = $urandom_range(99) < 10;
    packet.flags = 8'($urandom());
    packet.src_label = `ARD_LABEL_W'($urandom_range(63)) * 11'd31;
    packet.dst_label = `ARD_LABEL_W'($urandom());
    packet.src_uncovered = $urandom_range(99) < 8;
    packet.dst_uncovered = $urandom_range(99) < 8;
    return packet;
  endfunction

  // Counts from small to past 16 bits of product, so indices wrap
  task automatic write_counts(bit bank);
    tbl_data_t data;
    for (int index = 0; index < COUNTS; index++) begin
      eqid_t value = bit'($urandom_range(
          1
      )) ? eqid_t'($urandom_range(
          1, 300
      )) : eqid_t'($urandom());
      count[bank][index] = value;
      port.access(1'b1, bank, `ARD_T_BANKREG, index, tbl_data_t'(value), data);
    end
    port.release_port();
  endtask

  task automatic check_counts();
    tbl_data_t data;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int index = 0; index < COUNTS; index++) begin
        port.access(1'b0, bank[0], `ARD_T_BANKREG, index, '0, data);
        host_reads++;
        if (data != tbl_data_t'(count[bank][index])) begin
          fail($sformatf("count %0d of bank %0d reads %h", index, bank, data));
        end
      end
    end
    port.release_port();
  endtask

  // Write the entries that the queued packets will need
  task automatic flush_writes();
    tbl_data_t data;
    while (writes.size() != 0) begin
      entry_ref_t write = writes.pop_front();
      eqid_t value = entry[write.table_index][write.bank][write.index];
      port.access(1'b1, write.bank, table_id(write.table_index), write.index, tbl_data_t'(value),
                  data);
    end
    port.release_port();
  endtask

  // Packets are classified, and their entries written, before any is sent
  task automatic prepare(int total, bit both_epochs, output packet_t batch[$]);
    for (int index = 0; index < total; index++) begin
      packet_t packet = random_packet(both_epochs ? bit'($urandom_range(1)) : 1'b0);
      classify(packet);
      batch.push_back(packet);
    end
    flush_writes();
  endtask

  // Read back known entries, or write and read back a fresh one, in
  // either bank while packets flow
  task automatic host_traffic();
    tbl_data_t data;
    int table_index = $urandom_range(TABLES - 1);
    bit bank = bit'($urandom_range(1));
    int index = $urandom_range(DEPTH[table_index] - 1);
    if (!entry[table_index][bank].exists(index)) begin
      eqid_t value = eqid_t'($urandom());
      port.access(1'b1, bank, table_id(table_index), index, tbl_data_t'(value), data);
      entry[table_index][bank][index] = value;
    end
    port.access(1'b0, bank, table_id(table_index), index, '0, data);
    host_reads++;
    if (data != tbl_data_t'(entry[table_index][bank][index])) begin
      string place = $sformatf("table %0d bank %0d entry %0d", table_index, bank, index);
      eqid_t value = data[`ARD_EQID_W-1:0];
      fail($sformatf("%s reads %h, expected %h", place, value, entry[table_index][bank][index]));
    end
    port.release_port();
  endtask

  task automatic run_traffic();
    while (traffic.size() != 0) host_traffic();
    while (pending.size() != 0) @(posedge aclk);
  endtask

  task automatic check_port_edges();
    tbl_data_t data;
    bit acked;
    port.expect_no_ack(`ARD_T_LBL_SRC4, 10, acked);
    if (acked) fail("ack for a table the unit does not own");
    port.access(1'b1, 1'b0, `ARD_T_BANKREG, COUNTS, '1, data);
    port.access(1'b0, 1'b0, `ARD_T_BANKREG, COUNTS, '0, data);
    if (data != '0) fail("read past the count registers returned data");
    port.access(1'b0, 1'b1, `ARD_T_PH0_PROTO, `ARD_PH0_PROTO_DEPTH, '0, data);
    if (data != '0) fail("read past the protocol table returned data");
    port.release_port();
  endtask

  initial begin
    int seed;
    int packets;
    tbl_data_t data;
    packet_t batch[$];

    seed = 1;
    packets = 3000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("packets=%d", packets));
    process::self().srandom(seed);
    @(posedge aresetn);

    $display("tb_rfc: seed %0d, count registers after reset", seed);
    check_counts();
    check_port_edges();

    $display("tb_rfc: counts and tables for both banks");
    write_counts(1'b0);
    write_counts(1'b1);
    check_counts();
    prepare(packets, 1'b1, batch);
    traffic = batch;

    $display("tb_rfc: %0d packets in both epochs with host accesses beside them", packets);
    run_traffic();

    $display("tb_rfc: new counts and tables for bank 1 under epoch-0 traffic");
    prepare(packets, 1'b0, batch);
    traffic = batch;
    write_counts(1'b1);
    prepare(packets, 1'b1, batch);
    while (traffic.size() != 0 || pending.size() != 0) @(posedge aclk);
    check_counts();
    traffic = batch;
    run_traffic();

    $display("tb_rfc: reset in mid-traffic with host accesses waiting");
    prepare(packets, 1'b1, batch);
    traffic = batch;
    fork
      begin
        repeat (100) @(posedge aclk);
        reset_cycles = 3;
        @(negedge aresetn);
        traffic.delete();
        count = '{default: '0};
      end
      repeat (60) host_traffic();
    join
    while (pending.size() != 0) @(posedge aclk);

    $display("tb_rfc: both ports in the first cycle after reset");
    count = '{default: '0};
    prepare(packets / 10, 1'b1, batch);
    reset_cycles = 2;
    @(negedge aresetn);
    traffic = batch;
    @(posedge aresetn);
    port.access(1'b0, 1'b1, `ARD_T_BANKREG, `ARD_BR_CNT_T2, '0, data);
    host_reads++;
    if (data != '0) fail("count register survived reset");
    port.release_port();
    while (pending.size() != 0 || traffic.size() != 0) @(posedge aclk);

    $display("tb_rfc: counts written again after reset");
    write_counts(1'b0);
    write_counts(1'b1);
    prepare(packets / 10, 1'b1, batch);
    traffic = batch;
    run_traffic();

    if (checked == 0 || matched == 0 || forced == 0) fail("a result class was never checked");
    $display(
        "tb_rfc: %0d results (%0d matches, %0d forced to no match) and %0d host reads checked, %0d errors",
        checked, matched, forced, host_reads, errors);
    if (errors != 0) $fatal(1, "tb_rfc FAILED");
    $display("tb_rfc PASSED");
    $finish;
  end

  initial begin
    int limit;
    limit = 5_000_000;
    void'($value$plusargs("timeout=%d", limit));
    repeat (limit) @(posedge aclk);
    $fatal(1, "tb_rfc: timed out after %0d cycles", limit);
  end

endmodule
