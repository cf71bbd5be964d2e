// Label bank checker

`include "ard_defs.vh"

module ard_label_epoch_chk (
    input logic                  clk,
    input logic                  aresetn,
    input logic                  op_valid,
    input logic [`ARD_OPB_W-1:0] op_data,
    input logic [          15:0] level_busy,
    input logic [           7:0] level_steer
);

  localparam int HISTORY = 12;
  localparam int LEVEL_GAP = 3;

  // Packets and their stamped epoch over the last cycles, youngest first
  logic [HISTORY-1:0] packet_reg;
  logic [HISTORY-1:0] epoch_reg;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      packet_reg <= '0;
    end else begin
      packet_reg <= {packet_reg[HISTORY-2:0], op_valid && `ARD_OPB_KIND(op_data) == `ARD_OP_PKT};
    end
    epoch_reg <= {epoch_reg[HISTORY-2:0], `ARD_OPB_EPOCH(op_data)};
  end

  // Level N of each lane reads three cycles after level N-1, and its node
  // register selects the bank one cycle after the read
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    for (genvar level = 0; level < 4; level++) begin : g_level
      localparam int AGE = LEVEL_GAP * level;

      logic [1:0] expected_busy;

      assign expected_busy = {
        packet_reg[AGE] && epoch_reg[AGE], packet_reg[AGE] && !epoch_reg[AGE]
      };

      a_label_bank_read :
      assert property (@(posedge clk) !aresetn || level_busy[(lane*4+level)*2+:2] == expected_busy)
      else
        $error(
            "ard_label: lane %0d level %0d read banks %b",
            lane,
            level + 1,
            level_busy[(lane*4+level)*2+:2]
        );

      a_label_bank_data :
      assert property (@(posedge clk)
          !(aresetn && packet_reg[AGE+1]) || level_steer[lane*4+level] == epoch_reg[AGE+1])
      else $error("ard_label: lane %0d level %0d took data of the other bank", lane, level + 1);
    end
  end

endmodule
