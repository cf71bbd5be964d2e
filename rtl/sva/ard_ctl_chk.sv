// Control block checker

`include "ard_defs.vh"
`include "sva/ard_since_reset.svh"

module ard_ctl_chk #(
    parameter int LBL_L1_DEPTH    = `ARD_LBL_L1_NODES,
    parameter int LBL_L2_DEPTH    = `ARD_LBL_L2_NODES,
    parameter int LBL_L3_DEPTH    = `ARD_LBL_L3_NODES,
    parameter int LBL_L4_DEPTH    = `ARD_LBL_L4_NODES,
    parameter int RFC_PORT_DEPTH  = `ARD_PH0_PORT_DEPTH,
    parameter int RFC_PROTO_DEPTH = `ARD_PH0_PROTO_DEPTH,
    parameter int RFC_T1_DEPTH    = `ARD_T1_DEPTH,
    parameter int RFC_T2_DEPTH    = `ARD_T2_DEPTH,
    parameter int RFC_T3_DEPTH    = `ARD_T3_DEPTH,
    parameter int OVL_RULES       = `ARD_OVL_RULES,
    parameter int CNT_RULES       = `ARD_NUM_RULES
) (
    input logic aclk,
    input logic aresetn,

    input logic [`ARD_AXIL_AW-1:0] s_axil_awaddr,
    input logic                    s_axil_awvalid,
    input logic                    s_axil_awready,
    input logic [            31:0] s_axil_wdata,
    input logic [             3:0] s_axil_wstrb,
    input logic                    s_axil_wvalid,
    input logic                    s_axil_wready,
    input logic [             1:0] s_axil_bresp,
    input logic                    s_axil_bvalid,
    input logic                    s_axil_bready,
    input logic [`ARD_AXIL_AW-1:0] s_axil_araddr,
    input logic                    s_axil_arvalid,
    input logic                    s_axil_arready,
    input logic [            31:0] s_axil_rdata,
    input logic [             1:0] s_axil_rresp,
    input logic                    s_axil_rvalid,
    input logic                    s_axil_rready,

    input logic                       tbl_req,
    input logic                       tbl_we,
    input logic                       tbl_bank,
    input logic [     `ARD_TBL_W-1:0] tbl_id,
    input logic [`ARD_TBL_ADDR_W-1:0] tbl_addr,
    input logic [`ARD_TBL_DATA_W-1:0] tbl_wdata,
    input logic                       lbl_tbl_ack,
    input logic                       rfc_tbl_ack,

    input logic       epoch,
    input logic [1:0] policy_valid,
    input logic       commit_pending,
    input logic       reval_start,

    input logic                      ovl_we,
    input logic [`ARD_OVL_IDX_W-1:0] ovl_index,

    input logic                   hcmd_valid,
    input logic                   hcmd_ready,
    input logic [  `ARD_OP_W-1:0] hcmd_kind,
    input logic [ `ARD_KEY_W-1:0] hcmd_key,
    input logic [  `ARD_ST_W-1:0] hcmd_state,
    input logic [           31:0] hcmd_timeout,
    input logic [`ARD_RULE_W-1:0] hcmd_rule,
    input logic                   hres_valid,
    input logic                   flush_done,

    input logic                   cnt_rd_req,
    input logic [`ARD_RULE_W-1:0] cnt_rd_rule,
    input logic                   cnt_rd_ack,
    input logic                   cnt_clr_req,
    input logic [`ARD_RULE_W-1:0] cnt_clr_rule,
    input logic                   cnt_clr_all,
    input logic                   cnt_clr_ack,

    input logic [5:0] irq_status,
    input logic [5:0] irq_enable,
    input logic       irq,

    input logic                                   wr_commit,
    input logic [                            9:0] wr_word,
    input logic [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc_slot,
    input logic [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc_ftab,
    input logic [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_inc_verdict,
    input logic [             32*`ARD_STAT_N-1:0] stat_value
);

  // Outstanding transfers and commands
  int unsigned aw_open;
  int unsigned w_open;
  int unsigned ar_open;
  int unsigned results_open;
  int unsigned flushes_open;

  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire b_take = s_axil_bvalid && s_axil_bready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire r_take = s_axil_rvalid && s_axil_rready;
  wire hcmd_take = hcmd_valid && hcmd_ready;

  always @(posedge aclk) begin
    if (!aresetn) begin
      aw_open      <= 0;
      w_open       <= 0;
      ar_open      <= 0;
      results_open <= 0;
      flushes_open <= 0;
    end else begin
      aw_open <= aw_open + int'(aw_take) - int'(b_take);
      w_open <= w_open + int'(w_take) - int'(b_take);
      ar_open <= ar_open + int'(ar_take) - int'(r_take);
      results_open <= results_open + int'(hcmd_take && hcmd_kind != `ARD_OP_FLUSH) -
          int'(hres_valid);
      flushes_open <= flushes_open + int'(hcmd_take && hcmd_kind == `ARD_OP_FLUSH) -
          int'(flush_done);
    end
  end

  // Cycles since reset, for the properties that read the cycle before
  int unsigned since_reset;
  `ARD_COUNT_SINCE_RESET(since_reset, aclk, aresetn, 1)

  // Nothing is offered during reset
  a_reset_quiet :
  assert property (@(posedge aclk) !aresetn |->
      !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid)
  else $error("ard_ctl: AXI4-Lite handshake offered during reset");

  // Responses hold until taken
  a_b_hold :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("ard_ctl: write response dropped or changed before bready");

  a_r_hold :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("ard_ctl: read response dropped or changed before rready");

  // One transfer of each direction at a time, one response per request
  a_write_single :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) aw_open <= 1 && w_open <= 1)
  else $error("ard_ctl: more than one write accepted");

  a_read_single :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) ar_open <= 1)
  else $error("ard_ctl: more than one read accepted");

  a_b_has_request :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) s_axil_bvalid |-> aw_open == 1 && w_open == 1)
  else $error("ard_ctl: write response without a write");

  a_r_has_request :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) s_axil_rvalid |-> ar_open == 1)
  else $error("ard_ctl: read response without a read");

  a_no_awready_while_open :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) aw_open != 0 |-> !s_axil_awready)
  else $error("ard_ctl: awready while a write address is open");

  a_no_wready_while_open :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) w_open != 0 |-> !s_axil_wready)
  else $error("ard_ctl: wready while write data is open");

  a_no_arready_while_open :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) ar_open != 0 |-> !s_axil_arready)
  else $error("ard_ctl: arready while a read is open");

  // Master side of the handshakes
  a_master_aw_hold :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("ard_ctl: master withdrew or changed AW");

  a_master_w_hold :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("ard_ctl: master withdrew or changed W");

  a_master_ar_hold :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("ard_ctl: master withdrew or changed AR");

  // Table port
  a_tbl_hold :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_req && !(lbl_tbl_ack || rfc_tbl_ack) |=> tbl_req && $stable(
      tbl_we
  ) && $stable(
      tbl_bank
  ) && $stable(
      tbl_id
  ) && $stable(
      tbl_addr
  ) && $stable(
      tbl_wdata
  ))
  else $error("ard_ctl: table request dropped or changed before its ack");

  a_tbl_lbl_owner :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) lbl_tbl_ack |-> tbl_req && tbl_id < `ARD_T_PH0_SPORT)
  else $error("ard_ctl: label ack for table %0d", tbl_id);

  a_tbl_rfc_owner :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) rfc_tbl_ack |-> tbl_req && tbl_id >= `ARD_T_PH0_SPORT && tbl_id <= `ARD_T_BANKREG)
  else $error("ard_ctl: RFC ack for table %0d", tbl_id);

  a_tbl_write_shadow :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_req && tbl_we |-> tbl_bank != epoch)
  else $error("ard_ctl: table write to the active bank %0d", epoch);

  a_tbl_write_start :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && tbl_req && tbl_we && !$past(
      tbl_req
  ) |-> !$past(
      commit_pending
  ))
  else $error("ard_ctl: table write command started while a commit is pending");

  // Epoch flips only inside a commit, onto a valid bank, with no write open
  a_flip_pending :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && $changed(
      epoch
  ) |-> $past(
      commit_pending
  ))
  else $error("ard_ctl: epoch flipped without COMMIT_PENDING");

  a_flip_valid :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && $changed(
      epoch
  ) |-> policy_valid[epoch])
  else $error("ard_ctl: epoch flipped to a bank without a policy");

  a_flip_no_write :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && $changed(
      epoch
  ) |-> !$past(
      tbl_req && tbl_we
  ))
  else $error("ard_ctl: epoch flipped with a table write open");

  a_reval_at_flip :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) reval_start |-> since_reset >= 1 && $changed(
      epoch
  ))
  else $error("ard_ctl: revalidation started outside a flip");

  // Overlay writes are single pulses
  a_ovl_pulse :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) ovl_we |=> !ovl_we)
  else $error("ard_ctl: overlay write held longer than one cycle");

  // Flow commands
  a_hcmd_hold :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) hcmd_valid && !hcmd_ready |=> hcmd_valid && $stable(
      hcmd_kind
  ) && $stable(
      hcmd_key
  ) && $stable(
      hcmd_state
  ) && $stable(
      hcmd_timeout
  ) && $stable(
      hcmd_rule
  ))
  else $error("ard_ctl: flow command dropped or changed before hcmd_ready");

  a_hcmd_insert_args :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) hcmd_valid &&
      hcmd_kind == `ARD_OP_INSERT |-> hcmd_timeout >= 32'd1000 && hcmd_timeout <= 32'd3600000000)
  else $error("ard_ctl: insert issued with timeout %0d", hcmd_timeout);

  a_hcmd_one_open :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) hcmd_valid |-> results_open == 0 && flushes_open == 0)
  else $error("ard_ctl: flow command issued while another is open");

  a_hres_expected :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) hres_valid |-> results_open != 0)
  else $error("ard_ctl: flow result without a command");

  a_flush_done_expected :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) flush_done |-> flushes_open != 0)
  else $error("ard_ctl: flush_done without a flush");

  // Counter ports
  a_cnt_rd_hold :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) cnt_rd_req && !cnt_rd_ack |=> cnt_rd_req && $stable(
      cnt_rd_rule
  ))
  else $error("ard_ctl: counter read dropped or changed before its ack");

  a_cnt_rd_rule :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) cnt_rd_req |-> int'(cnt_rd_rule) < CNT_RULES)
  else $error("ard_ctl: counter read of rule %0d", cnt_rd_rule);

  a_cnt_clr_rule :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) cnt_clr_req && !cnt_clr_all |-> int'(cnt_clr_rule) < CNT_RULES)
  else $error("ard_ctl: counter clear of rule %0d", cnt_clr_rule);

  // Table and overlay writes stay inside the tables of this build
  function automatic int table_depth(logic [`ARD_TBL_W-1:0] id);
    case (id)
      `ARD_T_LBL_SRC1, `ARD_T_LBL_DST1: return LBL_L1_DEPTH;
      `ARD_T_LBL_SRC2, `ARD_T_LBL_DST2: return LBL_L2_DEPTH;
      `ARD_T_LBL_SRC3, `ARD_T_LBL_DST3: return LBL_L3_DEPTH;
      `ARD_T_LBL_SRC4, `ARD_T_LBL_DST4: return LBL_L4_DEPTH;
      `ARD_T_PH0_SPORT, `ARD_T_PH0_DPORT: return RFC_PORT_DEPTH;
      `ARD_T_PH0_PROTO: return RFC_PROTO_DEPTH;
      `ARD_T_PH1: return RFC_T1_DEPTH;
      `ARD_T_PH2: return RFC_T2_DEPTH;
      `ARD_T_PH3: return RFC_T3_DEPTH;
      `ARD_T_BANKREG: return 4;
      default: return 0;
    endcase
  endfunction

  a_tbl_in_table :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) tbl_req |-> int'(tbl_addr) < table_depth(
      tbl_id
  ))
  else $error("ard_ctl: table %0d access at entry %0d", tbl_id, tbl_addr);

  a_ovl_in_rules :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) ovl_we |-> int'(ovl_index) < OVL_RULES)
  else $error("ard_ctl: overlay write to slot %0d", ovl_index);

  a_cnt_clr_hold :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) cnt_clr_req && !cnt_clr_ack |=> cnt_clr_req && $stable(
      cnt_clr_rule
  ) && $stable(
      cnt_clr_all
  ))
  else $error("ard_ctl: counter clear dropped or changed before its ack");

  a_cnt_rd_ack :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) cnt_rd_ack |-> cnt_rd_req)
  else $error("ard_ctl: counter read ack without a request");

  a_cnt_clr_ack :
  assert property (@(posedge aclk) disable iff (!$sampled(aresetn)) cnt_clr_ack |-> cnt_clr_req)
  else $error("ard_ctl: counter clear ack without a request");

  // Interrupt line follows the enabled status bits
  a_irq_level :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) 1'b1 |=> irq == |($past(
      irq_status
  ) & $past(
      irq_enable
  )))
  else $error("ard_ctl: irq does not follow IRQ_STATUS and IRQ_ENABLE");

  // Each statistic adds every event of the three sources, and a clear keeps
  // the events of its own cycle
  localparam logic [9:0] WORD_STAT = 10'h100;

  logic [32*`ARD_STAT_N-1:0] stat_expect;

  always @(posedge aclk) begin
    for (int index = 0; index < `ARD_STAT_N; index++) begin
      stat_expect[32*index+:32] <=
          (wr_commit && wr_word == WORD_STAT + 10'(index) ? 32'd0 : stat_value[32*index+:32]) +
          32'(stat_inc_slot[`ARD_STAT_INC_W*index+:`ARD_STAT_INC_W]) +
          32'(stat_inc_ftab[`ARD_STAT_INC_W*index+:`ARD_STAT_INC_W]) +
          32'(stat_inc_verdict[`ARD_STAT_INC_W*index+:`ARD_STAT_INC_W]);
    end
  end

  a_stat_count :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 |-> stat_value == stat_expect)
  else $error("ard_ctl: a statistic differs from the sum of its increments");

  // Coverage
  c_write_back_to_back :
  cover property (@(posedge aclk) disable iff (!$sampled(aresetn)) b_take ##1 aw_take);

  c_commit_refusal :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) commit_pending && s_axil_bvalid && s_axil_bresp == 2'b10);

  c_flip :
  cover property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) since_reset >= 1 && $changed(
      epoch
  ));

endmodule
