// Parser extension-header walk checker

module ard_parse_ext_chk #(
    parameter int PORT = 0,
    parameter int SLOTS = 35,
    parameter int INDEX_W = 6,
    parameter int INDEX_BASE = 5
) (
    input logic               aclk,
    input logic               aresetn,
    input logic               step1_done,
    input logic [  SLOTS-1:0] step1_onehot,
    input logic [INDEX_W-1:0] step1_index,
    input logic               step2_done,
    input logic [  SLOTS-1:0] step2_onehot,
    input logic [INDEX_W-1:0] step2_index,
    input logic               step3_done,
    input logic [  SLOTS-1:0] step3_onehot,
    input logic [INDEX_W-1:0] step3_index
);

  // A step takes the index past a fragment header from its pointer, so the
  // pointer must mark the slot of the index while the walk runs
  function automatic logic pointer_matches(logic [SLOTS-1:0] onehot, logic [INDEX_W-1:0] index);
    int slot = int'(index) - INDEX_BASE;
    return slot >= 0 && slot < SLOTS && onehot == (SLOTS'(1) << slot);
  endfunction

  a_step1_pointer :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) !step1_done |-> pointer_matches(
      step1_onehot, step1_index
  ))
  else
    $error(
        "ard_parse %0d: walk pointer %h after step 1, index %0d", PORT, step1_onehot, step1_index
    );

  a_step2_pointer :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) !step2_done |-> pointer_matches(
      step2_onehot, step2_index
  ))
  else
    $error(
        "ard_parse %0d: walk pointer %h after step 2, index %0d", PORT, step2_onehot, step2_index
    );

  a_step3_pointer :
  assert property (@(posedge aclk) disable iff (!$sampled(
      aresetn
  )) !step3_done |-> pointer_matches(
      step3_onehot, step3_index
  ))
  else
    $error(
        "ard_parse %0d: walk pointer %h after step 3, index %0d", PORT, step3_onehot, step3_index
    );

endmodule
