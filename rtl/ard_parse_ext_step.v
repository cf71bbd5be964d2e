// Parser IPv6 extension header step

module ard_parse_ext_step #(
    parameter SLOTS = 35,
    // L4 index of a header that starts in slot 0
    parameter INDEX_BASE = 5
) (
    input  wire [      SLOTS-1:0] slot_long,
    input  wire [      SLOTS-1:0] slot_frag,
    input  wire [      SLOTS-1:0] slot_offset,
    input  wire [    8*SLOTS-1:0] slot_next,
    input  wire [    6*SLOTS-1:0] slot_index,
    input  wire [SLOTS*SLOTS-1:0] slot_succ,
    input  wire [    2*SLOTS-1:0] slot_long_fault,
    input  wire [    2*SLOTS-1:0] slot_frag_fault,
    input  wire                   in_done,
    input  wire [      SLOTS-1:0] in_onehot,
    input  wire [            5:0] in_index,
    input  wire                   in_frag_header,
    input  wire [            7:0] in_proto,
    input  wire                   in_frag,
    input  wire [            1:0] in_fault,
    output reg                    out_done,
    output reg  [      SLOTS-1:0] out_onehot,
    output reg  [            5:0] out_index,
    output reg                    out_frag_header,
    output reg  [            7:0] out_proto,
    output reg                    out_frag,
    output reg  [            1:0] out_fault
);

  localparam INDEX_W = 6;
  localparam BYTE_W = 8;
  localparam FAULT_W = 2;
  localparam [FAULT_W-1:0] FAULT_NONE = 2'd0;
  // A fragment header is 8 bytes, two slots of 4
  localparam FRAG_SLOTS = 2;
  localparam [INDEX_W-1:0] FRAG_STEP = FRAG_SLOTS;
  localparam [INDEX_W-1:0] BASE = INDEX_BASE;

  // Read the slot under the pointer
  reg [ BYTE_W-1:0] pick_next;
  reg [INDEX_W-1:0] pick_index;
  reg [INDEX_W-1:0] pick_past_frag;
  reg               pick_long;
  reg               pick_frag;
  reg               pick_offset;
  reg [FAULT_W-1:0] pick_long_fault;
  reg [FAULT_W-1:0] pick_frag_fault;
  reg [  SLOTS-1:0] pick_succ;

  always @(*) begin : b_pick
    integer slot;
    reg [INDEX_W-1:0] past_frag;
    pick_next       = {BYTE_W{1'b0}};
    pick_index      = {INDEX_W{1'b0}};
    pick_past_frag  = {INDEX_W{1'b0}};
    pick_long       = 1'b0;
    pick_frag       = 1'b0;
    pick_offset     = 1'b0;
    pick_long_fault = FAULT_NONE;
    pick_frag_fault = FAULT_NONE;
    pick_succ       = {SLOTS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      past_frag = slot[INDEX_W-1:0] + BASE + FRAG_STEP;
      pick_past_frag = pick_past_frag | ({INDEX_W{in_onehot[slot]}} & past_frag);
      pick_next = pick_next | ({BYTE_W{in_onehot[slot]}} & slot_next[BYTE_W*slot+:BYTE_W]);
      pick_index = pick_index | ({INDEX_W{in_onehot[slot]}} & slot_index[INDEX_W*slot+:INDEX_W]);
      pick_long = pick_long | (in_onehot[slot] & slot_long[slot]);
      pick_frag = pick_frag | (in_onehot[slot] & slot_frag[slot]);
      pick_offset = pick_offset | (in_onehot[slot] & slot_offset[slot]);
      pick_long_fault = pick_long_fault | ({FAULT_W{in_onehot[slot]}} & slot_long_fault[FAULT_W*slot+:FAULT_W]);
      pick_frag_fault = pick_frag_fault | ({FAULT_W{in_onehot[slot]}} & slot_frag_fault[FAULT_W*slot+:FAULT_W]);
      pick_succ = pick_succ | ({SLOTS{in_onehot[slot]}} & slot_succ[SLOTS*slot+:SLOTS]);
    end
  end

  // Move the pointer over one header
  // The pointer and header class move on even after the walk is done or has
  // failed, so that the next step's select does not wait for the fault check.
  // Nothing reads them once the walk is done.
  always @(*) begin
    out_onehot      = in_frag_header ? in_onehot << FRAG_SLOTS : pick_succ;
    out_frag_header = pick_frag;
  end

  // Check the header and record the result
  // The index past a fragment header is taken from the pointer rather than
  // counted, which holds because the pointer always marks slot in_index - BASE
  // while the walk runs.
  wire [FAULT_W-1:0] fault = in_frag_header ? pick_frag_fault : pick_long_fault;

  always @(*) begin
    out_done  = in_done;
    out_index = in_index;
    out_proto = in_proto;
    out_frag  = in_frag;
    out_fault = in_fault;
    if (!in_done) begin
      if (fault != FAULT_NONE) begin
        out_done  = 1'b1;
        out_fault = fault;
      end else if (in_frag_header) begin
        out_index = pick_past_frag;
        out_proto = pick_next;
        if (pick_offset) begin
          out_frag = 1'b1;
          out_done = 1'b1;
        end else begin
          out_done = !(pick_long || pick_frag);
        end
      end else begin
        out_index = pick_index;
        out_proto = pick_next;
        out_done  = !(pick_long || pick_frag);
      end
    end
  end

endmodule
