// Time base and sweep tracking checker

`include "ard_defs.vh"
`include "sva/ard_since_reset.svh"

// The checker reads single fields of wide words, so unused bits are expected
// verilator lint_off UNUSEDSIGNAL

module ard_age_chk #(
    parameter int BUCKETS = `ARD_FT_BUCKETS
) (
    input logic                     aclk,
    input logic                     aresetn,
    input logic                     op_valid,
    input logic [   `ARD_OPB_W-1:0] op_data,
    input logic                     scan_take,
    input logic                     reval_start,
    input logic [             31:0] now_us,
    input logic                     fmark,
    input logic [  `ARD_RULE_W-1:0] flush_rule,
    input logic [`ARD_FT_BKT_W-1:0] scan_index,
    input logic                     flush_done,
    input logic                     reval_busy
);

  localparam int DRAIN = `ARD_SLOT_TO_VERDICT;

  logic        [`ARD_OP_W-1:0] kind;
  bit                          flush_op;
  bit                          scan_op;
  int unsigned                 scan_at;

  assign kind = `ARD_OPB_KIND(op_data);
  assign flush_op = op_valid && kind == `ARD_OP_FLUSH;
  assign scan_op = op_valid && kind == `ARD_OP_SCAN;
  assign scan_at = int'(`ARD_OPB_SCAN(op_data));

  // Cycles since reset, for the microsecond count
  int unsigned cycles;

  always_ff @(posedge aclk) begin
    if (!aresetn) cycles <= 0;
    else cycles <= cycles + 1;
  end

  a_now_exact :
  assert property (@(posedge aclk) !aresetn || now_us == 32'(cycles / `ARD_TICK_CYCLES))
  else $error("ard_age: now_us %0d at cycle %0d", now_us, cycles);

  // Cycles since reset
  int unsigned since_reset;
  `ARD_COUNT_SINCE_RESET(since_reset, aclk, aresetn, 1)

  // Values of the cycle before
  logic                     was_scan_take;
  logic [`ARD_FT_BKT_W-1:0] was_scan_index;
  logic                     was_flush_op;
  logic                     was_op_fmark;
  logic [  `ARD_RULE_W-1:0] was_op_frule;
  logic                     was_fmark;
  logic [  `ARD_RULE_W-1:0] was_flush_rule;
  int                       next_index;
  bit                       flush_kept;
  bit                       flush_loaded;

  always_ff @(posedge aclk) begin
    was_scan_take  <= scan_take;
    was_scan_index <= scan_index;
    was_flush_op   <= flush_op;
    was_op_fmark   <= `ARD_OPB_FMARK(op_data);
    was_op_frule   <= `ARD_OPB_FRULE(op_data);
    was_fmark      <= fmark;
    was_flush_rule <= flush_rule;
  end

  assign next_index   = (int'(was_scan_index) + 1) % BUCKETS;
  assign flush_loaded = fmark == was_op_fmark && flush_rule == was_op_frule;
  assign flush_kept   = fmark == was_fmark && flush_rule == was_flush_rule;

  // Scanner index moves by one per scan take
  a_scan_step :
  assert property (@(posedge aclk) !aresetn || since_reset == 0 || !was_scan_take ||
                   int'(scan_index) == next_index)
  else $error("ard_age: scanner index did not advance by one");

  a_scan_hold :
  assert property (@(posedge aclk) !aresetn || since_reset == 0 || was_scan_take ||
                   scan_index == was_scan_index)
  else $error("ard_age: scanner index moved without a scan take");

  // Flush stamps follow the flush slot
  a_flush_load :
  assert property (@(posedge aclk) !aresetn || since_reset == 0 || !was_flush_op || flush_loaded)
  else $error("ard_age: flush stamps not loaded from the flush slot");

  a_flush_hold :
  assert property (@(posedge aclk) !aresetn || since_reset == 0 || was_flush_op || flush_kept)
  else $error("ard_age: flush stamps changed outside a flush slot");

  // Reference of the sweep that follows a flush or a revalidating commit
  typedef struct {
    bit waiting;
    bit sweeping;
    int drain;
  } sweep_t;

  sweep_t flush_model;
  sweep_t reval_model;
  bit     flush_model_done;
  bit     reval_model_busy;

  function automatic sweep_t sweep_step(input sweep_t model, input bit start);
    sweep_t next = model;
    if (next.drain > 0) next.drain--;
    if (start) begin
      next.waiting  = 1'b1;
      next.sweeping = 1'b0;
      next.drain    = 0;
    end else if (next.waiting && scan_op && scan_at == 0) begin
      next.waiting  = 1'b0;
      next.sweeping = 1'b1;
    end else if (next.sweeping && scan_op && scan_at == BUCKETS - 1) begin
      next.sweeping = 1'b0;
      next.drain    = DRAIN;
    end
    return next;
  endfunction

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      flush_model <= '{default: 0};
      reval_model <= '{default: 0};
    end else begin
      flush_model <= sweep_step(flush_model, flush_op);
      reval_model <= sweep_step(reval_model, reval_start);
    end
  end

  assign flush_model_done = flush_model.drain == 1;
  assign reval_model_busy = reval_model.waiting || reval_model.sweeping || reval_model.drain > 0;

  a_flush_done :
  assert property (@(posedge aclk) !aresetn || flush_done == flush_model_done)
  else $error("ard_age: flush_done %0b, expected %0b", flush_done, flush_model_done);

  a_reval_busy :
  assert property (@(posedge aclk) !aresetn || !(reval_model_busy || reval_start) || reval_busy)
  else $error("ard_age: reval_busy low while its sweep runs");

  // The busy flag drops one cycle after the reference, at the end of the drain
  logic was_model_busy;

  always_ff @(posedge aclk) was_model_busy <= reval_model_busy;

  a_reval_idle :
  assert property (@(posedge aclk) !aresetn || reval_model_busy || reval_start ||
                   (since_reset >= 1 && was_model_busy) || !reval_busy)
  else $error("ard_age: reval_busy high without a revalidation sweep");

endmodule
