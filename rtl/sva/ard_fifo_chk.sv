// FIFO checker

module ard_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8,
    parameter int ADDR_W = $clog2(DEPTH),
    parameter bit CHECK_SOURCE_STABLE = 1'b1
) (
    input logic             clk,
    input logic             aresetn,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [ ADDR_W:0] count
);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Check the parameters once
  initial begin
    assert (DEPTH >= 2 && DEPTH == (1 << ADDR_W))
    else
      $error(
          "ard_fifo: DEPTH %0d must be a power of two, at least 2, with ADDR_W %0d", DEPTH, ADDR_W
      );
  end

  // Reference queue
  logic        [WIDTH-1:0] model_queue[$];
  logic        [WIDTH-1:0] model_head;
  int unsigned             model_size;

  always @(posedge clk) begin
    if (!aresetn) begin
      model_queue.delete();
    end else begin
      if (pop && model_queue.size() != 0) begin
        void'(model_queue.pop_front());
      end
      if (push) begin
        model_queue.push_back(s_data);
      end
    end
    model_size <= model_queue.size();
    model_head <= model_queue.size() != 0 ? model_queue[0] : '0;
  end

  // Reset is a sampled term of each property rather than a disable iff
  // condition, because disable iff reads the current value and a synchronous
  // reset released on the same edge would not disable the attempt.

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !aresetn |=> !s_ready && !m_valid)
  else $error("ard_fifo: handshake offered after a reset cycle");

  // Occupancy
  a_no_push_full :
  assert property (@(posedge clk) aresetn && int'(count) == DEPTH |-> !s_ready)
  else $error("ard_fifo: ready while full");

  a_no_pop_empty :
  assert property (@(posedge clk) aresetn && count == '0 |-> !m_valid)
  else $error("ard_fifo: valid while empty");

  a_count_range :
  assert property (@(posedge clk) aresetn |-> int'(count) <= DEPTH)
  else $error("ard_fifo: count %0d above depth", count);

  a_count_step :
  assert property (@(posedge clk) aresetn |=> !aresetn || count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("ard_fifo: count does not follow pushes and pops");

  a_count_model :
  assert property (@(posedge clk) aresetn |-> int'(count) == model_size)
  else $error("ard_fifo: count %0d, reference holds %0d", count, model_size);

  // Data order
  a_pop_data :
  assert property (@(posedge clk) aresetn && pop |-> model_size != 0 && m_data == model_head)
  else $error("ard_fifo: popped %h, expected %h", m_data, model_head);

  // Output holds until taken
  a_output_stable :
  assert property (@(posedge clk)
      aresetn && m_valid && !m_ready |=> !aresetn || (m_valid && $stable(
      m_data
  )))
  else $error("ard_fifo: output changed before it was taken");

  // Source holds until taken
  if (CHECK_SOURCE_STABLE) begin : g_source
    a_source_stable :
    assert property (@(posedge clk)
        aresetn && s_valid && !s_ready |=> !aresetn || (s_valid && $stable(
        s_data
    )))
    else $error("ard_fifo: source changed an offered word");
  end

  // Coverage
  c_full :
  cover property (@(posedge clk) aresetn && int'(count) == DEPTH);

  c_full_push_pop :
  cover property (@(posedge clk) aresetn && int'(count) == DEPTH ##1 aresetn && push && pop);

  c_drain :
  cover property (@(posedge clk) aresetn && int'(count) == 1 && pop && !push);

endmodule
