// Flow table entry keeping checker

`include "ard_defs.vh"

module ard_ftab_keep_chk #(
    parameter int LAT = `ARD_FLOW_LAT
) (
    input logic                    clk,
    input logic                    aresetn,
    input logic                    track,
    input logic                    hop_valid,
    input logic [  `ARD_OPB_W-1:0] hop_data,
    input logic [`ARD_CANON_W-1:0] hop_canon,
    input logic                    hres_valid,
    input logic [   `ARD_CS_W-1:0] hres_status,
    input logic [   `ARD_ST_W-1:0] hres_state,
    input logic [ `ARD_RULE_W-1:0] hres_rule,
    input logic [            31:0] hres_timeout
);

  logic [`ARD_OP_W-1:0] kind;
  logic [         31:0] now;

  assign kind = `ARD_OPB_KIND(hop_data);
  assign now  = `ARD_OPB_NOW(hop_data);

  // Follow one host-inserted key from its insert to its queries. Any
  // operation that may remove or rewrite it spoils the rest of the run: a
  // delete, an insert or a packet of the key, or a flush.
  logic                    armed_reg;
  logic                    inserted_reg;
  logic                    spoiled_reg;
  logic [`ARD_CANON_W-1:0] key_reg;
  logic [   `ARD_ST_W-1:0] state_reg;
  logic [ `ARD_RULE_W-1:0] rule_reg;
  logic [            31:0] timeout_reg;
  logic [            31:0] since_reg;
  logic [         LAT-1:0] insert_pipe;
  logic [         LAT-1:0] query_pipe;
  logic                    same_key;
  logic                    start;
  logic                    spoils;
  logic                    checked_query;
  logic                    insert_result;
  logic                    query_result;

  assign same_key = hop_canon == key_reg;
  assign start = hop_valid && track && kind == `ARD_OP_INSERT &&
      (!armed_reg || spoiled_reg) && insert_pipe == '0 && query_pipe == '0;
  assign spoils = hop_valid && (kind == `ARD_OP_FLUSH ||
      (same_key && (kind == `ARD_OP_DELETE || kind == `ARD_OP_INSERT || kind == `ARD_OP_PKT)));
  assign checked_query = hop_valid && armed_reg && !spoiled_reg && same_key &&
      kind == `ARD_OP_QUERY && now - since_reg <= timeout_reg;
  assign insert_result = insert_pipe[LAT-1];
  assign query_result = query_pipe[LAT-1];

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      armed_reg   <= 1'b0;
      spoiled_reg <= 1'b0;
      insert_pipe <= '0;
      query_pipe  <= '0;
    end else begin
      insert_pipe <= {insert_pipe[LAT-2:0], start};
      query_pipe  <= {query_pipe[LAT-2:0], checked_query};
      if (start) begin
        armed_reg    <= 1'b1;
        inserted_reg <= 1'b0;
        spoiled_reg  <= 1'b0;
        key_reg      <= hop_canon;
        state_reg    <= `ARD_OPB_HSTATE(hop_data);
        rule_reg     <= `ARD_OPB_HRULE(hop_data);
        timeout_reg  <= `ARD_OPB_HTMO(hop_data);
        since_reg    <= now;
      end else if (armed_reg && spoils) begin
        spoiled_reg <= 1'b1;
      end
      if (insert_result) begin
        inserted_reg <= hres_status == `ARD_CS_DONE;
      end
    end
  end

  // A query after a successful insert finds the entry as inserted
  a_keep_found :
  assert property (@(posedge clk) !(aresetn && query_result && inserted_reg) ||
      (hres_valid && hres_status == `ARD_CS_DONE && hres_state == state_reg &&
       hres_rule == rule_reg && hres_timeout == timeout_reg))
  else
    $error(
        "ard_ftab: inserted key answered status %0d state %0d rule %0d",
        hres_status,
        hres_state,
        hres_rule
    );

endmodule
