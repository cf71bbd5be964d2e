// Ardabil-SPC top level

`include "ard_defs.vh"

module ard_top #(
    // Table sizes, full by default. The layout flow builds smaller ones.
    parameter FT_BUCKETS      = `ARD_FT_BUCKETS,
    parameter FT_WAYS         = `ARD_FT_WAYS,
    parameter LBL_L1_DEPTH    = `ARD_LBL_L1_NODES,
    parameter LBL_L2_DEPTH    = `ARD_LBL_L2_NODES,
    parameter LBL_L3_DEPTH    = `ARD_LBL_L3_NODES,
    parameter LBL_L4_DEPTH    = `ARD_LBL_L4_NODES,
    parameter RFC_PORT_DEPTH  = `ARD_PH0_PORT_DEPTH,
    parameter RFC_PROTO_DEPTH = `ARD_PH0_PROTO_DEPTH,
    parameter RFC_T1_DEPTH    = `ARD_T1_DEPTH,
    parameter RFC_T2_DEPTH    = `ARD_T2_DEPTH,
    parameter RFC_T3_DEPTH    = `ARD_T3_DEPTH,
    parameter OVL_RULES       = `ARD_OVL_RULES,
    parameter CNT_RULES       = `ARD_NUM_RULES
) (
    input wire aclk,
    input wire aresetn,

    input  wire [`ARD_DATA_W-1:0] s_axis0_tdata,
    input  wire [`ARD_KEEP_W-1:0] s_axis0_tkeep,
    input  wire                   s_axis0_tlast,
    input  wire                   s_axis0_tuser,
    input  wire                   s_axis0_tvalid,
    output wire                   s_axis0_tready,

    input  wire [`ARD_DATA_W-1:0] s_axis1_tdata,
    input  wire [`ARD_KEEP_W-1:0] s_axis1_tkeep,
    input  wire                   s_axis1_tlast,
    input  wire                   s_axis1_tuser,
    input  wire                   s_axis1_tvalid,
    output wire                   s_axis1_tready,

    output wire [`ARD_DATA_W-1:0] m_axis0_tdata,
    output wire [`ARD_KEEP_W-1:0] m_axis0_tkeep,
    output wire                   m_axis0_tlast,
    output wire                   m_axis0_tuser,
    output wire                   m_axis0_tvalid,

    output wire [`ARD_DATA_W-1:0] m_axis1_tdata,
    output wire [`ARD_KEEP_W-1:0] m_axis1_tkeep,
    output wire                   m_axis1_tlast,
    output wire                   m_axis1_tuser,
    output wire                   m_axis1_tvalid,

    output wire [`ARD_DATA_W-1:0] m_axis_log_tdata,
    output wire [`ARD_KEEP_W-1:0] m_axis_log_tkeep,
    output wire                   m_axis_log_tlast,
    output wire                   m_axis_log_tvalid,
    input  wire                   m_axis_log_tready,

    input  wire [`ARD_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [            31:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [`ARD_AXIL_AW-1:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [            31:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    output wire irq
);

  // Parser keys
  wire                                   key0_valid;
  wire [                 `ARD_KEY_W-1:0] key0_data;
  wire                                   key1_valid;
  wire [                 `ARD_KEY_W-1:0] key1_data;

  // Slot output, one operation per cycle
  wire                                   op_valid;
  wire [                 `ARD_OPB_W-1:0] op_data;

  // Overrun drops straight to the verdict rings
  wire [                            1:0] ovr_valid;
  wire [               2*`ARD_SEQ_W-1:0] ovr_seq;

  // Time, flush and scanner bookkeeping
  wire [                           31:0] now_us;
  wire                                   fmark;
  wire [                `ARD_RULE_W-1:0] flush_rule;
  wire [              `ARD_FT_BKT_W-1:0] scan_index;
  wire                                   scan_take;
  wire                                   flush_done;
  wire                                   reval_busy;
  wire                                   reval_start;

  // Host flow commands into the maintenance slot
  wire                                   hcmd_valid;
  wire                                   hcmd_ready;
  wire [                  `ARD_OP_W-1:0] hcmd_kind;
  wire [                 `ARD_KEY_W-1:0] hcmd_key;
  wire [                  `ARD_ST_W-1:0] hcmd_state;
  wire [                           31:0] hcmd_timeout;
  wire [                `ARD_RULE_W-1:0] hcmd_rule;

  // Host flow command results
  wire                                   hres_valid;
  wire [                  `ARD_CS_W-1:0] hres_status;
  wire [                  `ARD_ST_W-1:0] hres_state;
  wire [                           31:0] hres_age;
  wire [                `ARD_RULE_W-1:0] hres_rule;
  wire [                           31:0] hres_timeout;

  // Epoch and per-bank policy state
  wire                                   epoch;
  wire [                            1:0] policy_valid;
  wire [               2*`ARD_GEN_W-1:0] policy_gen;

  // Host table port
  wire                                   tbl_req;
  wire                                   tbl_we;
  wire                                   tbl_bank;
  wire [                 `ARD_TBL_W-1:0] tbl_id;
  wire [            `ARD_TBL_ADDR_W-1:0] tbl_addr;
  // The table window is wider than the widest label node
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            `ARD_TBL_DATA_W-1:0] tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                   lbl_tbl_ack;
  wire [            `ARD_TBL_DATA_W-1:0] lbl_tbl_rdata;
  wire                                   rfc_tbl_ack;
  wire [            `ARD_TBL_DATA_W-1:0] rfc_tbl_rdata;

  // Overlay host port
  wire                                   ovl_we;
  wire [             `ARD_OVL_IDX_W-1:0] ovl_index;
  wire [            `ARD_OVL_RULE_W-1:0] ovl_wrule;
  wire [             `ARD_OVL_IDX_W-1:0] ovl_rd_index;
  wire [            `ARD_OVL_RULE_W-1:0] ovl_rd_rule;

  // Configuration registers
  wire [                           31:0] hash_salt0;
  wire [                           31:0] hash_salt1;
  wire [                 `ARD_ACT_W-1:0] default_action;
  wire                                   nopolicy_fwd;
  wire                                   collision_fwd;
  wire [                           15:0] exc_fwd;
  wire [       32*`ARD_NUM_TIMEOUTS-1:0] timeouts;
  wire                                   log_enable;
  // SYN proxy configuration
  wire [                          127:0] px_key_data;
  wire                                   px_key_apply;
  wire [                            2:0] px_key_status;
  wire [                           63:0] px_mss;
  wire [                           15:0] px_adv_mss;
  wire [                            3:0] px_adv_wscale;
  wire [                            7:0] px_ttl;
  wire [                            7:0] px_hop_limit;
  wire [                           15:0] px_rst_gap;
  wire [                           31:0] px_resend;
  wire [                           31:0] link_rate;
  wire [                           31:0] link_slack;
  // Cookies
  wire                                   ck_valid;
  wire [                 `ARD_CKR_W-1:0] ck_data;
  // Response descriptors
  wire                                   desc_valid;
  wire                                   desc_port;
  wire [                  `ARD_DS_W-1:0] desc_data;

  // Labels
  wire                                   lbl_valid;
  wire [               `ARD_LABEL_W-1:0] src_label;
  wire                                   src_uncovered;
  wire [               `ARD_LABEL_W-1:0] dst_label;
  wire                                   dst_uncovered;

  // RFC result
  wire                                   rfc_valid;
  wire                                   rfc_match;
  wire [                 `ARD_ACT_W-1:0] rfc_action;
  wire [            `ARD_RFC_RULE_W-1:0] rfc_rule;

  // Merged classification result
  wire                                   cls_valid;
  wire [                 `ARD_CLS_W-1:0] cls_data;

  // Hashed operation
  wire                                   hop_valid;
  wire [                 `ARD_OPB_W-1:0] hop_data;
  wire [               `ARD_CANON_W-1:0] hop_canon;
  wire                                   hop_dir;
  wire [            4*`ARD_FT_BKT_W-1:0] hop_index;

  // Verdicts into the rings
  wire                                   vd_valid;
  wire                                   vd_port;
  wire [                 `ARD_SEQ_W-1:0] vd_seq;
  wire [                  `ARD_VD_W-1:0] vd_data;

  // Flow table status
  wire                                   ftab_init_done;

  // Counter host port
  wire                                   cnt_rd_req;
  wire [                `ARD_RULE_W-1:0] cnt_rd_rule;
  wire                                   cnt_rd_ack;
  wire [                          127:0] cnt_rd_data;
  wire                                   cnt_clr_req;
  wire [                `ARD_RULE_W-1:0] cnt_clr_rule;
  wire                                   cnt_clr_all;
  wire                                   cnt_clr_ack;
  wire                                   cnt_init_done;

  // Statistics increments
  wire [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_slot;
  wire [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_ftab;
  wire [`ARD_STAT_N*`ARD_STAT_INC_W-1:0] stat_verdict;

  // Port parsers
  ard_parse #(
      .PORT(0)
  ) u_parse0 (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .s_axis_tdata (s_axis0_tdata),
      .s_axis_tkeep (s_axis0_tkeep),
      .s_axis_tlast (s_axis0_tlast),
      .s_axis_tuser (s_axis0_tuser),
      .s_axis_tvalid(s_axis0_tvalid),
      .s_axis_tready(s_axis0_tready),
      .key_valid    (key0_valid),
      .key_data     (key0_data)
  );

  ard_parse #(
      .PORT(1)
  ) u_parse1 (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .s_axis_tdata (s_axis1_tdata),
      .s_axis_tkeep (s_axis1_tkeep),
      .s_axis_tlast (s_axis1_tlast),
      .s_axis_tuser (s_axis1_tuser),
      .s_axis_tvalid(s_axis1_tvalid),
      .s_axis_tready(s_axis1_tready),
      .key_valid    (key1_valid),
      .key_data     (key1_data)
  );

  // Slot rotation
  ard_slot u_slot (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .key0_valid  (key0_valid),
      .key0_data   (key0_data),
      .key1_valid  (key1_valid),
      .key1_data   (key1_data),
      .epoch       (epoch),
      .now_us      (now_us),
      .fmark       (fmark),
      .flush_rule  (flush_rule),
      .scan_index  (scan_index),
      .scan_take   (scan_take),
      .scan_enable (ftab_init_done),
      .hcmd_valid  (hcmd_valid),
      .hcmd_ready  (hcmd_ready),
      .hcmd_kind   (hcmd_kind),
      .hcmd_key    (hcmd_key),
      .hcmd_state  (hcmd_state),
      .hcmd_timeout(hcmd_timeout),
      .hcmd_rule   (hcmd_rule),
      .op_valid    (op_valid),
      .op_data     (op_data),
      .ovr_valid   (ovr_valid),
      .ovr_seq     (ovr_seq),
      .stat_inc    (stat_slot)
  );

  // Address labels
  ard_label #(
      .L1_DEPTH(LBL_L1_DEPTH),
      .L2_DEPTH(LBL_L2_DEPTH),
      .L3_DEPTH(LBL_L3_DEPTH),
      .L4_DEPTH(LBL_L4_DEPTH)
  ) u_label (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .op_valid     (op_valid),
      .op_data      (op_data),
      .tbl_req      (tbl_req),
      .tbl_we       (tbl_we),
      .tbl_bank     (tbl_bank),
      .tbl_id       (tbl_id),
      .tbl_addr     (tbl_addr),
      .tbl_wdata    (tbl_wdata[`ARD_LBL_LEAF_NODE_W-1:0]),
      .tbl_ack      (lbl_tbl_ack),
      .tbl_rdata    (lbl_tbl_rdata),
      .lbl_valid    (lbl_valid),
      .src_label    (src_label),
      .src_uncovered(src_uncovered),
      .dst_label    (dst_label),
      .dst_uncovered(dst_uncovered)
  );

  // Recursive flow classification
  ard_rfc #(
      .PORT_DEPTH (RFC_PORT_DEPTH),
      .PROTO_DEPTH(RFC_PROTO_DEPTH),
      .T1_DEPTH   (RFC_T1_DEPTH),
      .T2_DEPTH   (RFC_T2_DEPTH),
      .T3_DEPTH   (RFC_T3_DEPTH)
  ) u_rfc (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .op_valid     (op_valid),
      .op_data      (op_data),
      .lbl_valid    (lbl_valid),
      .src_label    (src_label),
      .src_uncovered(src_uncovered),
      .dst_label    (dst_label),
      .dst_uncovered(dst_uncovered),
      .tbl_req      (tbl_req),
      .tbl_we       (tbl_we),
      .tbl_bank     (tbl_bank),
      .tbl_id       (tbl_id),
      .tbl_addr     (tbl_addr),
      .tbl_wdata    (tbl_wdata[`ARD_EQID_W-1:0]),
      .tbl_ack      (rfc_tbl_ack),
      .tbl_rdata    (rfc_tbl_rdata),
      .rfc_valid    (rfc_valid),
      .rfc_match    (rfc_match),
      .rfc_action   (rfc_action),
      .rfc_rule     (rfc_rule)
  );

  // Overlay rules and merge
  ard_ovl #(
      .RULES(OVL_RULES)
  ) u_ovl (
      .aclk          (aclk),
      .aresetn       (aresetn),
      .op_valid      (op_valid),
      .op_data       (op_data),
      .rfc_valid     (rfc_valid),
      .rfc_match     (rfc_match),
      .rfc_action    (rfc_action),
      .rfc_rule      (rfc_rule),
      .default_action(default_action),
      .ovl_we        (ovl_we),
      .ovl_index     (ovl_index),
      .ovl_wrule     (ovl_wrule),
      .ovl_rd_index  (ovl_rd_index),
      .ovl_rd_rule   (ovl_rd_rule),
      .cls_valid     (cls_valid),
      .cls_data      (cls_data)
  );

  // Canonical key and bucket indices
  ard_hash u_hash (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .op_valid  (op_valid),
      .op_data   (op_data),
      .hash_salt0(hash_salt0),
      .hash_salt1(hash_salt1),
      .hop_valid (hop_valid),
      .hop_data  (hop_data),
      .hop_canon (hop_canon),
      .hop_dir   (hop_dir),
      .hop_index (hop_index)
  );

  // SYN proxy cookies
  ard_cookie u_cookie (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .op_valid  (op_valid),
      .op_data   (op_data),
      .key_apply (px_key_apply),
      .key_data  (px_key_data),
      .mss_class (px_mss),
      .key_status(px_key_status),
      .ck_valid  (ck_valid),
      .ck_data   (ck_data)
  );

  // Flow table and state machine
  ard_ftab #(
      .BUCKETS(FT_BUCKETS),
      .WAYS   (FT_WAYS)
  ) u_ftab (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .hop_valid    (hop_valid),
      .hop_data     (hop_data),
      .hop_canon    (hop_canon),
      .hop_dir      (hop_dir),
      .hop_index    (hop_index),
      .cls_valid    (cls_valid),
      .cls_data     (cls_data),
      .ck_valid     (ck_valid),
      .ck_data      (ck_data),
      .px_adv_mss   (px_adv_mss),
      .px_adv_wscale(px_adv_wscale),
      .px_mss       (px_mss),
      .px_rst_gap   (px_rst_gap),
      .px_resend    (px_resend),
      .policy_valid (policy_valid),
      .policy_gen   (policy_gen),
      .nopolicy_fwd (nopolicy_fwd),
      .collision_fwd(collision_fwd),
      .exc_fwd      (exc_fwd),
      .timeouts     (timeouts),
      .init_done    (ftab_init_done),
      .vd_valid     (vd_valid),
      .vd_port      (vd_port),
      .vd_seq       (vd_seq),
      .vd_data      (vd_data),
      .desc_valid   (desc_valid),
      .desc_port    (desc_port),
      .desc_data    (desc_data),
      .hres_valid   (hres_valid),
      .hres_status  (hres_status),
      .hres_state   (hres_state),
      .hres_age     (hres_age),
      .hres_rule    (hres_rule),
      .hres_timeout (hres_timeout),
      .stat_inc     (stat_ftab)
  );

  // Time, scanner, flush and revalidation bookkeeping
  ard_age #(
      .BUCKETS(FT_BUCKETS)
  ) u_age (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .op_valid   (op_valid),
      .op_data    (op_data),
      .scan_take  (scan_take),
      .reval_start(reval_start),
      .now_us     (now_us),
      .fmark      (fmark),
      .flush_rule (flush_rule),
      .scan_index (scan_index),
      .flush_done (flush_done),
      .reval_busy (reval_busy)
  );

  // Delay lines, verdict rings, counters and log
  ard_verdict #(
      .CNT_RULES(CNT_RULES)
  ) u_verdict (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .s_axis0_tdata    (s_axis0_tdata),
      .s_axis0_tkeep    (s_axis0_tkeep),
      .s_axis0_tlast    (s_axis0_tlast),
      .s_axis0_tuser    (s_axis0_tuser),
      .s_axis0_tvalid   (s_axis0_tvalid & s_axis0_tready),
      .s_axis1_tdata    (s_axis1_tdata),
      .s_axis1_tkeep    (s_axis1_tkeep),
      .s_axis1_tlast    (s_axis1_tlast),
      .s_axis1_tuser    (s_axis1_tuser),
      .s_axis1_tvalid   (s_axis1_tvalid & s_axis1_tready),
      .m_axis0_tdata    (m_axis0_tdata),
      .m_axis0_tkeep    (m_axis0_tkeep),
      .m_axis0_tlast    (m_axis0_tlast),
      .m_axis0_tuser    (m_axis0_tuser),
      .m_axis0_tvalid   (m_axis0_tvalid),
      .m_axis1_tdata    (m_axis1_tdata),
      .m_axis1_tkeep    (m_axis1_tkeep),
      .m_axis1_tlast    (m_axis1_tlast),
      .m_axis1_tuser    (m_axis1_tuser),
      .m_axis1_tvalid   (m_axis1_tvalid),
      .m_axis_log_tdata (m_axis_log_tdata),
      .m_axis_log_tkeep (m_axis_log_tkeep),
      .m_axis_log_tlast (m_axis_log_tlast),
      .m_axis_log_tvalid(m_axis_log_tvalid),
      .m_axis_log_tready(m_axis_log_tready),
      .vd_valid         (vd_valid),
      .vd_port          (vd_port),
      .vd_seq           (vd_seq),
      .vd_data          (vd_data),
      .desc_valid       (desc_valid),
      .desc_port        (desc_port),
      .desc_data        (desc_data),
      .px_ttl           (px_ttl),
      .px_hop_limit     (px_hop_limit),
      .link_rate        (link_rate),
      .link_slack       (link_slack),
      .ovr_valid        (ovr_valid),
      .ovr_seq          (ovr_seq),
      .now_us           (now_us),
      .log_enable       (log_enable),
      .cnt_rd_req       (cnt_rd_req),
      .cnt_rd_rule      (cnt_rd_rule),
      .cnt_rd_ack       (cnt_rd_ack),
      .cnt_rd_data      (cnt_rd_data),
      .cnt_clr_req      (cnt_clr_req),
      .cnt_clr_rule     (cnt_clr_rule),
      .cnt_clr_all      (cnt_clr_all),
      .cnt_clr_ack      (cnt_clr_ack),
      .cnt_init_done    (cnt_init_done),
      .stat_inc         (stat_verdict)
  );

  // Registers, windows, commands and interrupts
  ard_ctl #(
      .LBL_L1_DEPTH   (LBL_L1_DEPTH),
      .LBL_L2_DEPTH   (LBL_L2_DEPTH),
      .LBL_L3_DEPTH   (LBL_L3_DEPTH),
      .LBL_L4_DEPTH   (LBL_L4_DEPTH),
      .RFC_PORT_DEPTH (RFC_PORT_DEPTH),
      .RFC_PROTO_DEPTH(RFC_PROTO_DEPTH),
      .RFC_T1_DEPTH   (RFC_T1_DEPTH),
      .RFC_T2_DEPTH   (RFC_T2_DEPTH),
      .RFC_T3_DEPTH   (RFC_T3_DEPTH),
      .OVL_RULES      (OVL_RULES),
      .CNT_RULES      (CNT_RULES)
  ) u_ctl (
      .aclk            (aclk),
      .aresetn         (aresetn),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .now_us          (now_us),
      .epoch           (epoch),
      .policy_valid    (policy_valid),
      .policy_gen      (policy_gen),
      .reval_start     (reval_start),
      .reval_busy      (reval_busy),
      .tbl_req         (tbl_req),
      .tbl_we          (tbl_we),
      .tbl_bank        (tbl_bank),
      .tbl_id          (tbl_id),
      .tbl_addr        (tbl_addr),
      .tbl_wdata       (tbl_wdata),
      .lbl_tbl_ack     (lbl_tbl_ack),
      .lbl_tbl_rdata   (lbl_tbl_rdata),
      .rfc_tbl_ack     (rfc_tbl_ack),
      .rfc_tbl_rdata   (rfc_tbl_rdata),
      .ovl_we          (ovl_we),
      .ovl_index       (ovl_index),
      .ovl_wrule       (ovl_wrule),
      .ovl_rd_index    (ovl_rd_index),
      .ovl_rd_rule     (ovl_rd_rule),
      .hcmd_valid      (hcmd_valid),
      .hcmd_ready      (hcmd_ready),
      .hcmd_kind       (hcmd_kind),
      .hcmd_key        (hcmd_key),
      .hcmd_state      (hcmd_state),
      .hcmd_timeout    (hcmd_timeout),
      .hcmd_rule       (hcmd_rule),
      .hres_valid      (hres_valid),
      .hres_status     (hres_status),
      .hres_state      (hres_state),
      .hres_age        (hres_age),
      .hres_rule       (hres_rule),
      .hres_timeout    (hres_timeout),
      .flush_done      (flush_done),
      .ftab_init_done  (ftab_init_done),
      .cnt_rd_req      (cnt_rd_req),
      .cnt_rd_rule     (cnt_rd_rule),
      .cnt_rd_ack      (cnt_rd_ack),
      .cnt_rd_data     (cnt_rd_data),
      .cnt_clr_req     (cnt_clr_req),
      .cnt_clr_rule    (cnt_clr_rule),
      .cnt_clr_all     (cnt_clr_all),
      .cnt_clr_ack     (cnt_clr_ack),
      .cnt_init_done   (cnt_init_done),
      .hash_salt0      (hash_salt0),
      .hash_salt1      (hash_salt1),
      .default_action  (default_action),
      .nopolicy_fwd    (nopolicy_fwd),
      .collision_fwd   (collision_fwd),
      .exc_fwd         (exc_fwd),
      .timeouts        (timeouts),
      .log_enable      (log_enable),
      .px_key_data     (px_key_data),
      .px_key_apply    (px_key_apply),
      .px_key_status   (px_key_status),
      .px_mss          (px_mss),
      .px_adv_mss      (px_adv_mss),
      .px_adv_wscale   (px_adv_wscale),
      .px_ttl          (px_ttl),
      .px_hop_limit    (px_hop_limit),
      .px_rst_gap      (px_rst_gap),
      .px_resend       (px_resend),
      .link_rate       (link_rate),
      .link_slack      (link_slack),
      .stat_inc_slot   (stat_slot),
      .stat_inc_ftab   (stat_ftab),
      .stat_inc_verdict(stat_verdict)
  );

endmodule
