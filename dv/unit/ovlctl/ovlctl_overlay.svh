// Overlay reference and traffic, included in tb_ovlctl

// Bits of the rule layout that a slot keeps
localparam logic [`ARD_OVL_RULE_W-1:0] RULE_KEPT_MASK =
    (384'h1 << `ARD_OVR_VALID_LSB) |
    (((384'h1 << `ARD_OVR_ACT_W) - 384'h1) << `ARD_OVR_ACT_LSB) |
    (384'hfff << `ARD_OVR_PRIO_LSB) |
    (384'h1ff << `ARD_OVR_PROTO_LSB) |
    (384'hffff_ffff_ffff_ffff << `ARD_OVR_SPLO_LSB) |
    (384'h1ff << `ARD_OVR_DLEN_LSB) |
    (384'h1ff << `ARD_OVR_SLEN_LSB) |
    {128'h0, {256{1'b1}}};

// Rules as each packet must see them
logic [`ARD_OVL_RULE_W-1:0] shadow_rule[`ARD_OVL_RULES];

// Top bits of two 129-bit lines agree
function automatic bit line_match(logic [128:0] packet_line, logic [128:0] rule_line,
                                  logic [7:0] length);
  int count = length > 129 ? 129 : int'(length);
  for (int index = 0; index < count; index++) begin
    if (packet_line[128-index] != rule_line[128-index]) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic bit rule_match(logic [`ARD_OVL_RULE_W-1:0] rule, logic [`ARD_KEY_W-1:0] key);
  logic [15:0] splo = rule[`ARD_OVR_SPLO_LSB+:16];
  logic [15:0] sphi = rule[`ARD_OVR_SPHI_LSB+:16];
  logic [15:0] dplo = rule[`ARD_OVR_DPLO_LSB+:16];
  logic [15:0] dphi = rule[`ARD_OVR_DPHI_LSB+:16];
  logic [15:0] sport = key[`ARD_KEY_SPORT_LSB+:16];
  logic [15:0] dport = key[`ARD_KEY_DPORT_LSB+:16];
  bit full_ports = splo == 16'd0 && sphi == 16'hffff && dplo == 16'd0 && dphi == 16'hffff;

  if (!rule[`ARD_OVR_VALID_LSB]) return 1'b0;
  if (!line_match(
          {
            key[`ARD_KEY_FAM_LSB], key[`ARD_KEY_SRC_LSB+:128]
          },
          {
            rule[`ARD_OVR_SFAM_LSB], rule[`ARD_OVR_SRC_LSB+:128]
          },
          rule[`ARD_OVR_SLEN_LSB+:8]
      ))
    return 1'b0;
  if (!line_match(
          {
            key[`ARD_KEY_FAM_LSB], key[`ARD_KEY_DST_LSB+:128]
          },
          {
            rule[`ARD_OVR_DFAM_LSB], rule[`ARD_OVR_DST_LSB+:128]
          },
          rule[`ARD_OVR_DLEN_LSB+:8]
      ))
    return 1'b0;
  if (key[`ARD_KEY_FRAG_LSB]) begin
    if (!full_ports) return 1'b0;
  end else begin
    if (sport < splo || sport > sphi || dport < dplo || dport > dphi) return 1'b0;
  end
  if (!rule[`ARD_OVR_PANY_LSB] && rule[`ARD_OVR_PROTO_LSB+:8] != key[`ARD_KEY_PROTO_LSB+:8])
    return 1'b0;
  return 1'b1;
endfunction

// Walk the combined list: overlay rule of priority p just before RFC rule p
function automatic logic [`ARD_CLS_W-1:0] expected_cls(logic [`ARD_KEY_W-1:0] key, bit rfc_hit,
                                                       logic [`ARD_ACT_W-1:0] rfc_act,
                                                       logic [11:0] rfc_index,
                                                       logic [`ARD_ACT_W-1:0] default_act);
  int best = -1;
  logic [11:0] best_prio;
  logic [`ARD_CLS_W-1:0] cls = '0;
  for (int slot = 0; slot < `ARD_OVL_RULES; slot++) begin
    if (rule_match(shadow_rule[slot], key)) begin
      if (best < 0 || shadow_rule[slot][`ARD_OVR_PRIO_LSB+:12] < best_prio) begin
        best = slot;
        best_prio = shadow_rule[slot][`ARD_OVR_PRIO_LSB+:12];
      end
    end
  end
  if (best >= 0 && (!rfc_hit || best_prio <= rfc_index)) begin
    cls[`ARD_CLS_MATCH_LSB] = 1'b1;
    cls[`ARD_CLS_ACT_LSB+:`ARD_ACT_W] = shadow_rule[best][`ARD_OVR_ACT_LSB+:`ARD_ACT_W];
    cls[`ARD_CLS_RULE_LSB+:`ARD_RULE_W] = `ARD_RULE_W'(`ARD_OVL_BASE + best);
  end else if (rfc_hit) begin
    cls[`ARD_CLS_MATCH_LSB] = 1'b1;
    cls[`ARD_CLS_ACT_LSB+:`ARD_ACT_W] = rfc_act;
    cls[`ARD_CLS_RULE_LSB+:`ARD_RULE_W] = `ARD_RULE_W'(rfc_index);
  end else begin
    cls[`ARD_CLS_ACT_LSB+:`ARD_ACT_W] = default_act;
    cls[`ARD_CLS_RULE_LSB+:`ARD_RULE_W] = `ARD_RULE_NONE;
  end
  return cls;
endfunction

// Address pools, IPv4 in bits 127:96
logic [127:0] pool_addr[6];
logic pool_fam[6];

initial begin
  pool_addr[0] = {32'hc633_6407, 96'd0};
  pool_addr[1] = {32'hc633_6400, 96'd0};
  pool_addr[2] = {32'h0a00_0001, 96'd0};
  pool_addr[3] = {32'h0a01_0203, 96'd0};
  pool_addr[4] = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;
  pool_addr[5] = 128'h2001_0db8_0000_0001_0000_0000_0000_0002;
  for (int index = 0; index < 6; index++) pool_fam[index] = index >= 4;
  for (int slot = 0; slot < `ARD_OVL_RULES; slot++) shadow_rule[slot] = '0;
end

function automatic logic [7:0] random_length(bit fam);
  case ($urandom_range(
      5
  ))
    0: return 8'd0;
    1: return 8'd1;
    2: return fam ? 8'd65 : 8'd25;
    3: return fam ? 8'd129 : 8'd33;
    4: return 8'd200;
    default: return 8'($urandom_range(fam ? 129 : 33));
  endcase
endfunction

function automatic logic [`ARD_OVL_RULE_W-1:0] random_rule();
  logic [`ARD_OVL_RULE_W-1:0] rule = '0;
  int src = $urandom_range(5);
  int dst = $urandom_range(5);
  logic [15:0] lo;

  rule[`ARD_OVR_SRC_LSB+:128] = pool_addr[src];
  rule[`ARD_OVR_SFAM_LSB] = pool_fam[src];
  rule[`ARD_OVR_SLEN_LSB+:8] = random_length(pool_fam[src]);
  rule[`ARD_OVR_DST_LSB+:128] = pool_addr[dst];
  rule[`ARD_OVR_DFAM_LSB] = pool_fam[dst];
  rule[`ARD_OVR_DLEN_LSB+:8] = random_length(pool_fam[dst]);
  if ($urandom_range(2) == 0) begin
    rule[`ARD_OVR_SPLO_LSB+:16] = 16'd0;
    rule[`ARD_OVR_SPHI_LSB+:16] = 16'hffff;
    rule[`ARD_OVR_DPLO_LSB+:16] = 16'd0;
    rule[`ARD_OVR_DPHI_LSB+:16] = 16'hffff;
  end else begin
    lo = 16'($urandom_range(150));
    rule[`ARD_OVR_SPLO_LSB+:16] = lo;
    rule[`ARD_OVR_SPHI_LSB+:16] = lo + 16'($urandom_range(150));
    lo = 16'($urandom_range(150));
    rule[`ARD_OVR_DPLO_LSB+:16] = lo;
    rule[`ARD_OVR_DPHI_LSB+:16] = lo + 16'($urandom_range(150));
  end
  case ($urandom_range(
      3
  ))
    0: rule[`ARD_OVR_PROTO_LSB+:8] = `ARD_PROTO_TCP;
    1: rule[`ARD_OVR_PROTO_LSB+:8] = `ARD_PROTO_UDP;
    default: rule[`ARD_OVR_PROTO_LSB+:8] = `ARD_PROTO_ICMP;
  endcase
  rule[`ARD_OVR_PANY_LSB] = $urandom_range(2) == 0;
  rule[`ARD_OVR_PRIO_LSB+:12] = 12'($urandom_range(15));
  rule[`ARD_OVR_ACT_LSB+:`ARD_ACT_W] = `ARD_ACT_W'($urandom_range(`ARD_ACT_PROXY));
  rule[`ARD_OVR_VALID_LSB] = $urandom_range(9) != 0;

  // Keep some packets unmatched: no rule covers every packet
  if (rule[`ARD_OVR_SLEN_LSB+:8] < 2 && rule[`ARD_OVR_DLEN_LSB+:8] < 2) begin
    rule[`ARD_OVR_PANY_LSB] = 1'b0;
  end
  return rule;
endfunction

function automatic logic [`ARD_KEY_W-1:0] random_key();
  logic [`ARD_KEY_W-1:0] key = '0;
  int src = $urandom_range(5);
  int dst = $urandom_range(5);
  key[`ARD_KEY_FAM_LSB] = pool_fam[src];
  key[`ARD_KEY_SRC_LSB+:128] = pool_addr[src] ^
      ($urandom_range(3) == 0 ? 128'd1 << $urandom_range(127) : 128'd0);
  key[`ARD_KEY_DST_LSB+:128] = pool_addr[dst] ^
      ($urandom_range(3) == 0 ? 128'd1 << $urandom_range(127) : 128'd0);
  key[`ARD_KEY_SPORT_LSB+:16] = 16'($urandom_range(320));
  key[`ARD_KEY_DPORT_LSB+:16] = 16'($urandom_range(320));
  case ($urandom_range(
      3
  ))
    0: key[`ARD_KEY_PROTO_LSB+:8] = `ARD_PROTO_TCP;
    1: key[`ARD_KEY_PROTO_LSB+:8] = `ARD_PROTO_UDP;
    2: key[`ARD_KEY_PROTO_LSB+:8] = `ARD_PROTO_ICMP;
    default: key[`ARD_KEY_PROTO_LSB+:8] = 8'd50;
  endcase
  key[`ARD_KEY_FRAG_LSB] = $urandom_range(7) == 0;
  key[`ARD_KEY_FLAGS_LSB+:8] = 8'($urandom());
  key[`ARD_KEY_SEQ_LSB+:32] = $urandom();
  return key;
endfunction

// Traffic and scoreboard
bit traffic_on = 1'b0;
int traffic_percent = 80;
int checked_ops;
int overlay_wins;
int rfc_wins;
int no_matches;
localparam int RING = 64;
logic ring_valid[RING];
logic [`ARD_CLS_W-1:0] ring_expected[RING];
logic ring_rfc_valid[RING];
logic ring_rfc_match[RING];
logic [`ARD_ACT_W-1:0] ring_rfc_action[RING];
logic [11:0] ring_rfc_rule[RING];

always @(negedge clk) begin
  int slot_cycle;
  int check_index;
  int rfc_index;

  if (!aresetn) begin
    op_valid  = 1'b0;
    rfc_valid = 1'b0;
    for (int index = 0; index < RING; index++) begin
      ring_valid[index] = 1'b0;
      ring_rfc_valid[index] = 1'b0;
    end
    for (int slot = 0; slot < `ARD_OVL_RULES; slot++) shadow_rule[slot][`ARD_OVR_VALID_LSB] = 1'b0;
  end else begin
    slot_cycle  = int'(cycle);

    // Check the result of the operation slotted ARD_CLS_LAT cycles ago
    check_index = (slot_cycle - `ARD_CLS_LAT) % RING;
    if (slot_cycle >= `ARD_CLS_LAT) begin
      check(cls_valid == ring_valid[check_index], $sformatf(
            "cycle %0d: cls_valid %0d, expected %0d", slot_cycle, cls_valid, ring_valid[check_index]
            ));
      if (ring_valid[check_index]) begin
        checked_ops++;
        check(
            cls_data == ring_expected[check_index], $sformatf(
            "cycle %0d: cls_data %h, expected %h", slot_cycle, cls_data, ring_expected[check_index]
            ));
        if (ring_expected[check_index][`ARD_CLS_MATCH_LSB] &&
            ring_expected[check_index][`ARD_CLS_RULE_LSB+:`ARD_RULE_W] >= `ARD_OVL_BASE)
          overlay_wins++;
        else if (ring_expected[check_index][`ARD_CLS_MATCH_LSB]) rfc_wins++;
        else no_matches++;
      end
      ring_valid[check_index] = 1'b0;
    end

    // Drive the RFC result of the operation slotted ARD_RFC_LAT cycles ago
    rfc_index = (slot_cycle - `ARD_RFC_LAT) % RING;
    if (slot_cycle >= `ARD_RFC_LAT) begin
      rfc_valid  = ring_rfc_valid[rfc_index];
      rfc_match  = ring_rfc_match[rfc_index];
      rfc_action = ring_rfc_action[rfc_index];
      rfc_rule   = ring_rfc_rule[rfc_index];
    end

    // Slot a new operation against the rules as they are now
    op_valid = traffic_on && int'($urandom_range(99)) < traffic_percent;
    op_data = '0;
    op_data[`ARD_OPB_KIND_LSB+:`ARD_OP_W] = `ARD_OP_PKT;
    op_data[`ARD_OPB_KEY_LSB+:`ARD_KEY_W] = random_key();
    op_data[`ARD_OPB_NOW_LSB+:32] = now_us;
    ring_valid[slot_cycle%RING] = op_valid;
    ring_rfc_valid[slot_cycle%RING] = op_valid;
    ring_rfc_match[slot_cycle%RING] = $urandom_range(2) != 0;
    ring_rfc_action[slot_cycle%RING] = `ARD_ACT_W'($urandom_range(`ARD_ACT_PROXY));
    ring_rfc_rule[slot_cycle%RING] = 12'($urandom_range(20));
    if (op_valid)
      ring_expected[slot_cycle%RING] = expected_cls(
        op_data[`ARD_OPB_KEY_LSB+:`ARD_KEY_W],
        ring_rfc_match[slot_cycle%RING],
        ring_rfc_action[slot_cycle%RING],
        ring_rfc_rule[slot_cycle%RING],
        default_action
      );

    // A write seen now is in force from the next slot on
    if (ovl_we) shadow_rule[ovl_index] = ovl_wrule;
  end
end

// Set a slot through the staging words
task automatic overlay_set(input int slot, input logic [`ARD_OVL_RULE_W-1:0] rule);
  for (int word = 0; word < 12; word++) begin
    write_ok(REG_OVL_DATA + 12'(4 * word), rule[32*word+:32]);
  end
  write_ok(REG_OVL_CMD, 32'(slot));
endtask

task automatic overlay_read(input int slot, output logic [`ARD_OVL_RULE_W-1:0] rule);
  logic [31:0] data;
  write_ok(REG_OVL_CMD, 32'h100 | 32'(slot));
  for (int word = 0; word < 12; word++) begin
    read_value(REG_OVL_DATA + 12'(4 * word), data);
    rule[32*word+:32] = data;
  end
endtask
