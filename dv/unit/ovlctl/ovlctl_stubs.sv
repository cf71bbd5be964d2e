// Responders around the control block

`include "ard_defs.vh"

module ovlctl_stubs (
    input logic clk,
    input logic aresetn,

    input  logic                       tbl_req,
    input  logic                       tbl_we,
    input  logic                       tbl_bank,
    input  logic [     `ARD_TBL_W-1:0] tbl_id,
    input  logic [`ARD_TBL_ADDR_W-1:0] tbl_addr,
    input  logic [`ARD_TBL_DATA_W-1:0] tbl_wdata,
    output logic                       lbl_tbl_ack,
    output logic [`ARD_TBL_DATA_W-1:0] lbl_tbl_rdata,
    output logic                       rfc_tbl_ack,
    output logic [`ARD_TBL_DATA_W-1:0] rfc_tbl_rdata,

    input  logic reval_start,
    output logic reval_busy,

    input  logic                   hcmd_valid,
    output logic                   hcmd_ready,
    input  logic [  `ARD_OP_W-1:0] hcmd_kind,
    input  logic [ `ARD_KEY_W-1:0] hcmd_key,
    input  logic [  `ARD_ST_W-1:0] hcmd_state,
    input  logic [           31:0] hcmd_timeout,
    input  logic [`ARD_RULE_W-1:0] hcmd_rule,
    output logic                   hres_valid,
    output logic [  `ARD_CS_W-1:0] hres_status,
    output logic [  `ARD_ST_W-1:0] hres_state,
    output logic [           31:0] hres_age,
    output logic [`ARD_RULE_W-1:0] hres_rule,
    output logic [           31:0] hres_timeout,
    output logic                   flush_done,

    input  logic                   cnt_rd_req,
    input  logic [`ARD_RULE_W-1:0] cnt_rd_rule,
    output logic                   cnt_rd_ack,
    output logic [          127:0] cnt_rd_data,
    input  logic                   cnt_clr_req,
    input  logic [`ARD_RULE_W-1:0] cnt_clr_rule,
    input  logic                   cnt_clr_all,
    output logic                   cnt_clr_ack
);

  // Knobs set by the test
  int ack_percent = 50;
  int hcmd_ready_percent = 50;
  int result_delay = 40;
  int flush_delay = 200;
  int reval_cycles = 300;
  int cnt_delay = 5;

  // Records for the test to check
  logic [`ARD_TBL_DATA_W-1:0] tbl_mem[int];
  int tbl_writes;
  int tbl_reads;
  int hcmd_count;
  int flush_count;
  int clear_count;
  logic [`ARD_RULE_W-1:0] last_clear_rule;
  logic last_clear_all;
  logic [`ARD_KEY_W-1:0] last_key;
  logic [`ARD_OP_W-1:0] last_kind;
  logic [`ARD_ST_W-1:0] last_state;
  logic [31:0] last_timeout;
  logic [`ARD_RULE_W-1:0] last_rule;

  // Flows known to the stub, by key
  logic [`ARD_ST_W-1:0] flow_state[logic [`ARD_KEY_W-1:0]];
  logic [`ARD_RULE_W-1:0] flow_rule[logic [`ARD_KEY_W-1:0]];
  logic [31:0] flow_timeout[logic [`ARD_KEY_W-1:0]];

  function automatic int tbl_key(logic bank, logic [`ARD_TBL_W-1:0] id,
                                 logic [`ARD_TBL_ADDR_W-1:0] addr);
    return (int'(bank) << 22) | (int'(id) << 17) | int'(addr);
  endfunction

  // Table owners answer one request at a time, after a random wait
  always @(negedge clk) begin
    lbl_tbl_ack <= 1'b0;
    rfc_tbl_ack <= 1'b0;
    if (aresetn && tbl_req && !lbl_tbl_ack && !rfc_tbl_ack && int'($urandom_range(
            99
        )) < ack_percent) begin
      int key;
      logic [`ARD_TBL_DATA_W-1:0] data;
      key  = tbl_key(tbl_bank, tbl_id, tbl_addr);
      data = '0;
      if (tbl_we) begin
        tbl_mem[key] = tbl_wdata;
        tbl_writes++;
      end else begin
        if (tbl_mem.exists(key)) data = tbl_mem[key];
        tbl_reads++;
      end
      if (tbl_id < `ARD_T_PH0_SPORT) begin
        lbl_tbl_ack   <= 1'b1;
        lbl_tbl_rdata <= data;
      end else if (tbl_id <= `ARD_T_BANKREG) begin
        rfc_tbl_ack   <= 1'b1;
        rfc_tbl_rdata <= data;
      end
    end
  end

  // Revalidation sweep
  int reval_left = 0;
  always @(negedge clk) begin
    if (!aresetn) begin
      reval_left = 0;
    end else if (reval_start) begin
      reval_left = reval_cycles;
    end else if (reval_left > 0) begin
      reval_left--;
    end
    reval_busy <= reval_left > 0;
  end

  // Flow commands: accept, then answer after a delay
  int result_wait = -1;
  int flush_wait = -1;
  logic [`ARD_CS_W-1:0] pending_status;
  logic [`ARD_ST_W-1:0] pending_state;
  logic [`ARD_RULE_W-1:0] pending_rule;
  logic [31:0] pending_timeout;

  always @(negedge clk) begin
    hres_valid <= 1'b0;
    flush_done <= 1'b0;
    if (!aresetn) begin
      hcmd_ready  = 1'b0;
      result_wait = -1;
      flush_wait  = -1;
    end else begin
      // Decide ready first: the design samples this value at the next edge
      hcmd_ready = int'($urandom_range(99)) < hcmd_ready_percent;
      if (hcmd_valid && hcmd_ready) begin
        hcmd_count++;
        last_key = hcmd_key;
        last_kind = hcmd_kind;
        last_state = hcmd_state;
        last_timeout = hcmd_timeout;
        last_rule = hcmd_rule;
        pending_status = `ARD_CS_DONE;
        pending_state = '0;
        pending_rule = `ARD_RULE_NONE;
        pending_timeout = '0;
        case (hcmd_kind)
          `ARD_OP_INSERT: begin
            if (flow_state.exists(hcmd_key)) pending_status = `ARD_CS_EXISTS;
            flow_state[hcmd_key] = hcmd_state;
            flow_rule[hcmd_key] = hcmd_rule;
            flow_timeout[hcmd_key] = hcmd_timeout;
            pending_state = hcmd_state;
            pending_rule = hcmd_rule;
            pending_timeout = hcmd_timeout;
          end
          `ARD_OP_QUERY, `ARD_OP_DELETE: begin
            if (flow_state.exists(hcmd_key)) begin
              pending_state = flow_state[hcmd_key];
              pending_rule = flow_rule[hcmd_key];
              pending_timeout = flow_timeout[hcmd_key];
              if (hcmd_kind == `ARD_OP_DELETE) begin
                flow_state.delete(hcmd_key);
                flow_rule.delete(hcmd_key);
                flow_timeout.delete(hcmd_key);
              end
            end else begin
              pending_status = `ARD_CS_NOT_FOUND;
            end
          end
          default: ;
        endcase
        if (hcmd_kind == `ARD_OP_FLUSH) begin
          flush_count++;
          flush_wait = flush_delay;
        end else begin
          result_wait = result_delay;
        end
      end

      if (result_wait == 0) begin
        hres_valid   <= 1'b1;
        hres_status  <= pending_status;
        hres_state   <= pending_state;
        hres_age     <= pending_status == `ARD_CS_NOT_FOUND ? 32'd0 : 32'd7;
        hres_rule    <= pending_rule;
        hres_timeout <= pending_timeout;
      end
      if (result_wait >= 0) result_wait--;

      if (flush_wait == 0) flush_done <= 1'b1;
      if (flush_wait >= 0) flush_wait--;
    end
  end

  // Counter snapshots and clears
  int cnt_rd_wait = -1;
  int cnt_clr_wait = -1;
  always @(negedge clk) begin
    cnt_rd_ack  <= 1'b0;
    cnt_clr_ack <= 1'b0;
    if (!aresetn) begin
      cnt_rd_wait  = -1;
      cnt_clr_wait = -1;
    end else begin
      if (cnt_rd_req && !cnt_rd_ack) begin
        if (cnt_rd_wait < 0) cnt_rd_wait = cnt_delay;
        if (cnt_rd_wait == 0) begin
          cnt_rd_ack <= 1'b1;
          cnt_rd_data <= {
            32'h0000_00b0, 32'(cnt_rd_rule) * 32'd64, 32'h0000_00a0, 32'(cnt_rd_rule) + 32'd1
          };
        end
        cnt_rd_wait--;
      end
      if (cnt_clr_req && !cnt_clr_ack) begin
        if (cnt_clr_wait < 0) cnt_clr_wait = cnt_delay;
        if (cnt_clr_wait == 0) begin
          cnt_clr_ack <= 1'b1;
          clear_count++;
          last_clear_rule = cnt_clr_rule;
          last_clear_all  = cnt_clr_all;
        end
        cnt_clr_wait--;
      end
    end
  end

endmodule
