// Parser IPv6 extension header step

module ard_parse_ext_step #(
    parameter SLOTS = 35
) (
    input  wire [  SLOTS-1:0] slot_long,
    input  wire [  SLOTS-1:0] slot_frag,
    input  wire [  SLOTS-1:0] slot_offset,
    input  wire [8*SLOTS-1:0] slot_next,
    input  wire [6*SLOTS-1:0] slot_index,
    input  wire [2*SLOTS-1:0] slot_long_fault,
    input  wire [2*SLOTS-1:0] slot_frag_fault,
    input  wire               in_done,
    input  wire [  SLOTS-1:0] in_onehot,
    input  wire [        5:0] in_index,
    input  wire               in_frag_header,
    input  wire [        7:0] in_proto,
    input  wire               in_frag,
    input  wire [        1:0] in_fault,
    output reg                out_done,
    output reg  [  SLOTS-1:0] out_onehot,
    output reg  [        5:0] out_index,
    output reg                out_frag_header,
    output reg  [        7:0] out_proto,
    output reg                out_frag,
    output reg  [        1:0] out_fault
);

  localparam INDEX_W = 6;
  localparam BYTE_W = 8;
  localparam FAULT_W = 2;
  localparam [FAULT_W-1:0] FAULT_NONE = 2'd0;
  // A fragment header is 8 bytes, two slots of 4
  localparam FRAG_SLOTS = 2;

  // Read the slot under the pointer
  reg [ BYTE_W-1:0] pick_next;
  reg [INDEX_W-1:0] pick_index;
  reg               pick_long;
  reg               pick_frag;
  reg               pick_offset;
  reg [FAULT_W-1:0] pick_long_fault;
  reg [FAULT_W-1:0] pick_frag_fault;

  always @(*) begin : b_pick
    integer slot;
    pick_next       = {BYTE_W{1'b0}};
    pick_index      = {INDEX_W{1'b0}};
    pick_long       = 1'b0;
    pick_frag       = 1'b0;
    pick_offset     = 1'b0;
    pick_long_fault = FAULT_NONE;
    pick_frag_fault = FAULT_NONE;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      pick_next = pick_next | ({BYTE_W{in_onehot[slot]}} & slot_next[BYTE_W*slot+:BYTE_W]);
      pick_index = pick_index | ({INDEX_W{in_onehot[slot]}} & slot_index[INDEX_W*slot+:INDEX_W]);
      pick_long = pick_long | (in_onehot[slot] & slot_long[slot]);
      pick_frag = pick_frag | (in_onehot[slot] & slot_frag[slot]);
      pick_offset = pick_offset | (in_onehot[slot] & slot_offset[slot]);
      pick_long_fault = pick_long_fault | ({FAULT_W{in_onehot[slot]}} & slot_long_fault[FAULT_W*slot+:FAULT_W]);
      pick_frag_fault = pick_frag_fault | ({FAULT_W{in_onehot[slot]}} & slot_frag_fault[FAULT_W*slot+:FAULT_W]);
    end
  end

  // Decode the next pointer of a length-coded header
  reg [SLOTS-1:0] long_onehot;

  always @(*) begin : b_decode
    integer slot;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      long_onehot[slot] = (pick_index == slot[INDEX_W-1:0]);
    end
  end

  // Advance over one header
  wire [FAULT_W-1:0] fault = in_frag_header ? pick_frag_fault : pick_long_fault;

  always @(*) begin
    out_done        = in_done;
    out_onehot      = in_onehot;
    out_index       = in_index;
    out_frag_header = in_frag_header;
    out_proto       = in_proto;
    out_frag        = in_frag;
    out_fault       = in_fault;
    if (!in_done) begin
      if (fault != FAULT_NONE) begin
        out_done  = 1'b1;
        out_fault = fault;
      end else if (in_frag_header) begin
        out_index       = in_index + FRAG_SLOTS;
        out_onehot      = in_onehot << FRAG_SLOTS;
        out_proto       = pick_next;
        out_frag_header = pick_frag;
        if (pick_offset) begin
          out_frag = 1'b1;
          out_done = 1'b1;
        end else begin
          out_done = !(pick_long || pick_frag);
        end
      end else begin
        out_index       = pick_index;
        out_onehot      = long_onehot;
        out_proto       = pick_next;
        out_frag_header = pick_frag;
        out_done        = !(pick_long || pick_frag);
      end
    end
  end

endmodule
