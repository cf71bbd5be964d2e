// RFC bank checker

`include "ard_defs.vh"

module ard_rfc_epoch_chk (
    input logic                  clk,
    input logic                  aresetn,
    input logic                  op_valid,
    input logic [`ARD_OPB_W-1:0] op_data,
    input logic [          11:0] table_busy,
    input logic [           5:0] table_steer
);

  localparam int HISTORY = `ARD_RFC_LAT;

  // Cycles from a packet's entry to its read of the source port, destination
  // port, protocol, phase 1, phase 2 and phase 3 tables
  localparam int READ_AGE[6] = '{0, 0, 0, 6, 15, 19};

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

  // Each table read is of the packet's own bank, and the data is steered
  // back from that bank one cycle later
  for (genvar index = 0; index < 6; index++) begin : g_table
    localparam int AGE = READ_AGE[index];

    logic [1:0] expected_busy;

    assign expected_busy = {packet_reg[AGE] && epoch_reg[AGE], packet_reg[AGE] && !epoch_reg[AGE]};

    a_rfc_bank_read :
    assert property (@(posedge clk) !aresetn || table_busy[index*2+:2] == expected_busy)
    else $error("ard_rfc: table %0d read banks %b", index, table_busy[index*2+:2]);

    a_rfc_bank_data :
    assert property (@(posedge clk)
        !(aresetn && packet_reg[AGE+1]) || table_steer[index] == epoch_reg[AGE+1])
    else $error("ard_rfc: table %0d took data of the other bank", index);
  end

endmodule
