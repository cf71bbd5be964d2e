// Flow table wait for the cookie

`include "ard_defs.vh"

module ard_ftab_delay #(
    parameter DELAY = `ARD_FTAB_DELAY
) (
    input wire aclk,
    input wire aresetn,

    // Hashed operation and its classification
    input wire                       hop_valid,
    input wire [     `ARD_OPB_W-1:0] hop_data,
    input wire [   `ARD_CANON_W-1:0] hop_canon,
    input wire                       hop_dir,
    input wire [4*`ARD_FT_BKT_W-1:0] hop_index,
    input wire [     `ARD_CLS_W-1:0] cls_data,

    // The same DELAY cycles later
    output wire                       op_valid,
    output wire [     `ARD_OPB_W-1:0] op_data,
    output wire [   `ARD_CANON_W-1:0] op_canon,
    output wire                       op_dir,
    output wire [4*`ARD_FT_BKT_W-1:0] op_index,
    output wire [     `ARD_CLS_W-1:0] op_cls
);

  // The proofs build the unit without the delay, which only shifts every operation
  generate
    if (DELAY == 0) begin : g_undelayed
      assign op_valid = hop_valid;
      assign op_data  = hop_data;
      assign op_canon = hop_canon;
      assign op_dir   = hop_dir;
      assign op_index = hop_index;
      assign op_cls   = cls_data;
    end else begin : g_delayed
      reg     [          DELAY-1:0] valid_pipe;
      reg     [     `ARD_OPB_W-1:0] data_pipe  [0:DELAY-1];
      reg     [   `ARD_CANON_W-1:0] canon_pipe [0:DELAY-1];
      reg     [          DELAY-1:0] dir_pipe;
      reg     [4*`ARD_FT_BKT_W-1:0] index_pipe [0:DELAY-1];
      reg     [     `ARD_CLS_W-1:0] cls_pipe   [0:DELAY-1];
      integer                       stage;

      always @(posedge aclk) begin
        data_pipe[0]  <= hop_data;
        canon_pipe[0] <= hop_canon;
        dir_pipe[0]   <= hop_dir;
        index_pipe[0] <= hop_index;
        cls_pipe[0]   <= cls_data;
        for (stage = 1; stage < DELAY; stage = stage + 1) begin
          data_pipe[stage]  <= data_pipe[stage-1];
          canon_pipe[stage] <= canon_pipe[stage-1];
          dir_pipe[stage]   <= dir_pipe[stage-1];
          index_pipe[stage] <= index_pipe[stage-1];
          cls_pipe[stage]   <= cls_pipe[stage-1];
        end
        if (!aresetn) begin
          valid_pipe <= {DELAY{1'b0}};
        end else begin
          valid_pipe[0] <= hop_valid;
          for (stage = 1; stage < DELAY; stage = stage + 1) begin
            valid_pipe[stage] <= valid_pipe[stage-1];
          end
        end
      end

      assign op_valid = valid_pipe[DELAY-1];
      assign op_data  = data_pipe[DELAY-1];
      assign op_canon = canon_pipe[DELAY-1];
      assign op_dir   = dir_pipe[DELAY-1];
      assign op_index = index_pipe[DELAY-1];
      assign op_cls   = cls_pipe[DELAY-1];
    end
  endgenerate

endmodule
