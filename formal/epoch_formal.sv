// Epoch formal harness

`include "ard_defs.vh"

module epoch_formal (
    input logic                       clk,
    input logic                       reset_request,
    input logic                       op_valid,
    input logic [     `ARD_OPB_W-1:0] op_data,
    input logic                       tbl_req,
    input logic                       tbl_we,
    input logic                       tbl_bank,
    input logic [     `ARD_TBL_W-1:0] tbl_id,
    input logic [`ARD_TBL_ADDR_W-1:0] tbl_addr,
    input logic [`ARD_TBL_DATA_W-1:0] tbl_wdata
);

  // Reset in the first cycle, and again whenever asked
  logic started = 1'b0;
  logic aresetn;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign aresetn = started && !reset_request;

  // Label and RFC units as they are joined in the top level
  logic                       lbl_tbl_ack;
  logic [`ARD_TBL_DATA_W-1:0] lbl_tbl_rdata;
  logic                       rfc_tbl_ack;
  logic [`ARD_TBL_DATA_W-1:0] rfc_tbl_rdata;
  logic                       lbl_valid;
  logic [   `ARD_LABEL_W-1:0] src_label;
  logic                       src_uncovered;
  logic [   `ARD_LABEL_W-1:0] dst_label;
  logic                       dst_uncovered;
  logic                       rfc_valid;
  logic                       rfc_match;
  logic [     `ARD_ACT_W-1:0] rfc_action;
  logic [               11:0] rfc_rule;

  ard_label u_label (
      .aclk         (clk),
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

  ard_rfc u_rfc (
      .aclk         (clk),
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

endmodule
