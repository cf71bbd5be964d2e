// Label unit testbench

`include "ard_defs.vh"
`include "label_set.svh"

module tb_label;

  localparam int LATENCY = `ARD_LBL_LAT;
  localparam int LEVELS = `ARD_LBL_LEVELS;
  localparam int LANES = 2;
  localparam int RESET_TRAFFIC = 2000;
  localparam int BANKS = 2;
  localparam int LEVEL_NODES[LEVELS] = '{
      `ARD_LBL_L1_NODES,
      `ARD_LBL_L2_NODES,
      `ARD_LBL_L3_NODES,
      `ARD_LBL_L4_NODES
  };

  typedef bit [`ARD_TBL_DATA_W-1:0] tbl_data_t;

  typedef struct {
    line_t src_line;
    line_t dst_line;
    bit    epoch;
    leaf_t src_leaf;
    leaf_t dst_leaf;
  } packet_t;

  typedef struct {
    int unsigned cycle;
    packet_t     packet;
  } expect_t;

  logic                    aclk = 1'b0;
  logic                    aresetn = 1'b0;
  logic                    op_valid = 1'b0;
  logic [  `ARD_OPB_W-1:0] op_data = '0;
  logic                    lbl_valid;
  logic [`ARD_LABEL_W-1:0] src_label;
  logic                    src_uncovered;
  logic [`ARD_LABEL_W-1:0] dst_label;
  logic                    dst_uncovered;

  tbl_port_if port (
      .aclk   (aclk),
      .aresetn(aresetn)
  );

  ard_label u_dut (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .op_valid     (op_valid),
      .op_data      (op_data),
      .tbl_req      (port.tbl_req),
      .tbl_we       (port.tbl_we),
      .tbl_bank     (port.tbl_bank),
      .tbl_id       (port.tbl_id),
      .tbl_addr     (port.tbl_addr),
      .tbl_wdata    (port.tbl_wdata[`ARD_LBL_LEAF_NODE_W-1:0]),
      .tbl_ack      (port.tbl_ack),
      .tbl_rdata    (port.tbl_rdata),
      .lbl_valid    (lbl_valid),
      .src_label    (src_label),
      .src_uncovered(src_uncovered),
      .dst_label    (dst_label),
      .dst_uncovered(dst_uncovered)
  );

  always #1 aclk = ~aclk;

  label_set sets[LANES][BANKS];
  packet_t traffic[$];
  expect_t pending[$];
  int unsigned cycle = 0;
  int errors = 0;
  int checked = 0;
  int uncovered = 0;
  int host_reads = 0;
  int maintenance_percent = 50;
  int reset_cycles = 4;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  `include "random_op.svh"

  function automatic void check_lane(string packet, string lane, line_t line, leaf_t seen,
                                     leaf_t expected);
    if (seen != expected) begin
      fail($sformatf("%s: %s %h gave %h, expected %h", packet, lane, line, seen, expected));
    end
  endfunction

  function automatic void check_result(expect_t head, leaf_t src_seen, leaf_t dst_seen);
    string packet = $sformatf("packet of cycle %0d, epoch %0d", head.cycle, head.packet.epoch);
    if (head.cycle + LATENCY != cycle) begin
      fail($sformatf("%s: result after %0d cycles", packet, cycle - head.cycle));
    end
    check_lane(packet, "source", head.packet.src_line, src_seen, head.packet.src_leaf);
    check_lane(packet, "destination", head.packet.dst_line, dst_seen, head.packet.dst_leaf);
  endfunction

  // Slot rotation: two port slots, then a maintenance slot. Reset is driven
  // here too, so that the first cycle after it can carry a packet.
  always @(posedge aclk) begin
    expect_t head;
    packet_t packet;
    logic [`ARD_OPB_W-1:0] op;
    logic [`ARD_KEY_W-1:0] key;

    if (!aresetn) begin
      pending.delete();
    end else if (lbl_valid) begin
      if (pending.size() == 0) begin
        fail("lbl_valid with no packet in flight");
      end else begin
        head = pending.pop_front();
        checked++;
        uncovered += head.packet.src_leaf[`ARD_LABEL_W] + head.packet.dst_leaf[`ARD_LABEL_W];
        check_result(head, {src_uncovered, src_label}, {dst_uncovered, dst_label});
      end
    end else if (pending.size() != 0 && pending[0].cycle + LATENCY <= cycle) begin
      fail($sformatf("no result for the packet of cycle %0d", pending[0].cycle));
      void'(pending.pop_front());
    end

    op_valid <= 1'b0;
    if (reset_cycles != 0) begin
      aresetn <= 1'b0;
      reset_cycles--;
      pending.delete();
    end else begin
      aresetn <= 1'b1;
      if (cycle % 3 != 2) begin
        if (traffic.size() != 0) begin
          packet = traffic.pop_front();
          op = random_op(`ARD_OP_PKT);
          key = `ARD_OPB_KEY(op);
          `ARD_KEY_FAM(key) = packet.src_line[`ARD_LINE_W-1];
          `ARD_KEY_SRC(key) = packet.src_line[`ARD_ADDR_W-1:0];
          `ARD_KEY_DST(key) = packet.dst_line[`ARD_ADDR_W-1:0];
          `ARD_OPB_KEY(op) = key;
          `ARD_OPB_EPOCH(op) = packet.epoch;
          op_valid <= 1'b1;
          op_data  <= op;
          pending.push_back('{cycle: cycle + 1, packet: packet});
        end
      end else if ($urandom_range(99) < maintenance_percent) begin
        op_valid <= 1'b1;
        op_data  <= random_op(bit'($urandom_range(1)) ? `ARD_OP_SCAN : `ARD_OP_QUERY);
      end
    end
    cycle++;
  end

  function automatic bit [`ARD_TBL_W-1:0] table_id(int lane, int level);
    return `ARD_TBL_W'((lane == 0 ? `ARD_T_LBL_SRC1 : `ARD_T_LBL_DST1) + level);
  endfunction

  task automatic load_bank(int bank);
    tbl_data_t unused;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int level = 0; level < LEVELS; level++) begin
        for (int node = 0; node < LEVEL_NODES[level]; node++) begin
          port.access(1'b1, bank[0], table_id(lane, level), node,
                      tbl_data_t'(sets[lane][bank].image[level][node]), unused);
        end
      end
    end
    port.release_port();
  endtask

  task automatic check_node(int lane, int bank, int level, int node);
    tbl_data_t data;
    port.access(1'b0, bank[0], table_id(lane, level), node, '0, data);
    host_reads++;
    if (data != tbl_data_t'(sets[lane][bank].image[level][node])) begin
      fail($sformatf(
           "lane %0d bank %0d level %0d node %0d reads back wrong", lane, bank, level + 1, node));
    end
  endtask

  task automatic check_random_nodes(int count);
    for (int index = 0; index < count; index++) begin
      int lane = $urandom_range(LANES - 1);
      int bank = $urandom_range(BANKS - 1);
      int level = $urandom_range(LEVELS - 1);
      check_node(lane, bank, level, $urandom_range(LEVEL_NODES[level] - 1));
    end
    port.release_port();
  endtask

  // Queue every lookup of both lanes at least once, up to an optional limit.
  // A packet carries one family bit, so lookups pair within a family.
  task automatic queue_traffic(bit both_epochs, int limit = 0);
    packet_t batch[BANKS][$];
    int banks = both_epochs ? BANKS : 1;
    for (int bank = 0; bank < banks; bank++) begin
      int by_family[LANES][2][$];
      for (int lane = 0; lane < LANES; lane++) begin
        for (int index = 0; index < sets[lane][bank].lookup_line.size(); index++) begin
          by_family[lane][sets[lane][bank].lookup_line[index][`ARD_LINE_W-1]].push_back(index);
        end
      end
      for (int family = 0; family < 2; family++) begin
        int src_count = by_family[0][family].size();
        int dst_count = by_family[1][family].size();
        int total = src_count > dst_count ? src_count : dst_count;
        if (total != 0 && (src_count == 0 || dst_count == 0)) begin
          $fatal(1, "bank %0d has lookups of family %0d in one lane only", bank, family);
        end
        for (int position = 0; position < total; position++) begin
          int src_index = by_family[0][family][position%src_count];
          int dst_index = by_family[1][family][position%dst_count];
          batch[bank].push_back('{src_line: sets[0][bank].lookup_line[src_index],
                                dst_line: sets[1][bank].lookup_line[dst_index], epoch: bank[0],
                                src_leaf: sets[0][bank].lookup_leaf[src_index],
                                dst_leaf: sets[1][bank].lookup_leaf[dst_index]});
        end
      end
      batch[bank].shuffle();
    end
    while (batch[0].size() != 0 || batch[1].size() != 0) begin
      int bank = batch[0].size() == 0 ? 1 : batch[1].size() == 0 ? 0 : $urandom_range(1);
      traffic.push_back(batch[bank].pop_front());
      if (traffic.size() == limit) break;
    end
  endtask

  task automatic drain();
    while (traffic.size() != 0 || pending.size() != 0) @(posedge aclk);
  endtask

  task automatic build_sets(int bank, string mode, int prefixes, int random_lookups);
    for (int lane = 0; lane < LANES; lane++) begin
      label_set set = new($sformatf("%s%0d", lane == 0 ? "src" : "dst", bank));
      set.generate_set(mode, prefixes);
      set.compile();
      set.make_lookups(random_lookups);
      sets[lane][bank] = set;
    end
  endtask

  // Requests the unit must not serve, and addresses past a table's end
  task automatic check_port_edges();
    tbl_data_t data;
    bit acked;
    port.expect_no_ack(`ARD_T_PH1, 10, acked);
    if (acked) fail("ack for a table the unit does not own");
    port.access(1'b1, 1'b0, `ARD_T_LBL_SRC2, `ARD_LBL_L2_NODES, '1, data);
    port.access(1'b0, 1'b0, `ARD_T_LBL_SRC2, `ARD_LBL_L2_NODES, '0, data);
    if (data != '0) fail("read past the end of a table returned data");
    port.access(1'b0, 1'b1, `ARD_T_LBL_DST1, 1, '0, data);
    if (data != '0) fail("read past the end of level 1 returned data");
    port.release_port();
  endtask

  // Reset in mid-traffic with host reads waiting, then use both ports in the
  // first cycle after a reset
  task automatic check_reset();
    tbl_data_t data;
    queue_traffic(1'b1, RESET_TRAFFIC);
    fork
      begin
        repeat (40) @(posedge aclk);
        reset_cycles = 3;
        @(negedge aresetn);
        traffic.delete();
        queue_traffic(1'b1, RESET_TRAFFIC);
      end
      check_random_nodes(30);
    join
    drain();

    reset_cycles = 2;
    @(negedge aresetn);
    traffic.delete();
    queue_traffic(1'b1, RESET_TRAFFIC);
    @(posedge aresetn);
    port.access(1'b0, 1'b1, `ARD_T_LBL_DST4, 5, '0, data);
    host_reads++;
    if (data != tbl_data_t'(sets[1][1].image[3][5])) fail("first read after reset differs");
    port.release_port();
    drain();
  endtask

  initial begin
    string mode;
    string model_dirs;
    int prefixes;
    int random_lookups;
    int seed;

    mode = "mixed";
    model_dirs = "";
    prefixes = 64;
    random_lookups = 256;
    seed = 1;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("prefixes=%d", prefixes));
    void'($value$plusargs("lookups=%d", random_lookups));
    void'($value$plusargs("model=%s", model_dirs));
    process::self().srandom(seed);

    @(posedge aresetn);

    $display("tb_label: table port edges");
    check_port_edges();

    if (model_dirs != "") begin
      // Four compiler outputs: source bank 0, destination bank 0, source bank 1, destination bank 1
      string dirs[$];
      int start;
      start = 0;
      for (int index = 0; index <= model_dirs.len(); index++) begin
        if (index == model_dirs.len() || model_dirs[index] == ",") begin
          dirs.push_back(model_dirs.substr(start, index - 1));
          start = index + 1;
        end
      end
      if (dirs.size() != 4) $fatal(1, "+model= needs four folders, got %0d", dirs.size());
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          sets[lane][bank] = new(dirs[2*bank+lane]);
          sets[lane][bank].load_model(dirs[2*bank+lane]);
        end
      end
      $display("tb_label: loaded compiler output from %s", model_dirs);
    end else begin
      $display("tb_label: seed %0d, mode %s, %0d prefixes per table", seed, mode, prefixes);
      for (int bank = 0; bank < BANKS; bank++) build_sets(bank, mode, prefixes, random_lookups);
    end

    $display("tb_label: loading both banks");
    load_bank(0);
    load_bank(1);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int level = 0; level < 2; level++) begin
          for (int node = 0; node < LEVEL_NODES[level]; node++) check_node(lane, bank, level, node);
        end
      end
    end
    check_random_nodes(40);

    $display("tb_label: lookups in both epochs with host reads beside them");
    queue_traffic(1'b1);
    while (traffic.size() != 0) check_random_nodes(1);
    drain();
    $display("tb_label: %0d results checked", checked);

    // Compiler output has no second set, so bank 1 then takes bank 0's tables
    $display("tb_label: reloading bank 1 under epoch-0 traffic");
    if (model_dirs == "") begin
      build_sets(1, mode == "wild" ? "mixed" : "wild", prefixes, random_lookups);
    end else begin
      for (int lane = 0; lane < LANES; lane++) sets[lane][1] = sets[lane][0];
    end
    queue_traffic(1'b0);
    load_bank(1);
    drain();
    queue_traffic(1'b1);
    drain();
    $display("tb_label: %0d results checked", checked);

    $display("tb_label: reset in mid-traffic");
    maintenance_percent = 100;
    check_reset();

    if (checked == 0) fail("no result was checked");
    $display(
        "tb_label: %0d results (%0d of %0d labels uncovered) and %0d host reads checked, %0d errors",
        checked, uncovered, 2 * checked, host_reads, errors);
    if (errors != 0) $fatal(1, "tb_label FAILED");
    $display("tb_label PASSED");
    $finish;
  end

  initial begin
    int limit;
    limit = 20_000_000;
    void'($value$plusargs("timeout=%d", limit));
    repeat (limit) @(posedge aclk);
    $fatal(1, "tb_label: timed out after %0d cycles", limit);
  end

endmodule
