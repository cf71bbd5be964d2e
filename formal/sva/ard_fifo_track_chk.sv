// FIFO tracked-word checker

module ard_fifo_track_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8,
    parameter int ADDR_W = $clog2(DEPTH),
    parameter int SHOW_LIMIT = 2
) (
    input logic             clk,
    input logic             aresetn,
    input logic             track,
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

  // One word at a time is followed from its push to its pop. A word is
  // tracked by its position, so a lost, repeated or reordered word ahead of
  // it moves it and shows as a wrong word at the head.
  logic             tracking_reg;
  logic [WIDTH-1:0] tracked_reg;
  logic [ ADDR_W:0] ahead_reg;
  logic [ ADDR_W:0] ahead_now;
  logic             start;
  logic             tracked_pop;

  assign start       = aresetn && push && track && (!tracking_reg || tracked_pop);
  assign tracked_pop = tracking_reg && pop && ahead_reg == '0;
  assign ahead_now   = count - (ADDR_W + 1)'(pop);

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      tracking_reg <= 1'b0;
    end else if (start) begin
      tracking_reg <= 1'b1;
      tracked_reg  <= s_data;
      ahead_reg    <= ahead_now;
    end else if (tracked_pop) begin
      tracking_reg <= 1'b0;
    end else if (tracking_reg && pop) begin
      ahead_reg <= ahead_reg - (ADDR_W + 1)'(1);
    end
  end

  // Count cycles in which a stored word is not shown
  logic [3:0] hidden_reg;

  always_ff @(posedge clk) begin
    if (!aresetn || m_valid || count == '0) begin
      hidden_reg <= '0;
    end else if (hidden_reg != '1) begin
      hidden_reg <= hidden_reg + 4'd1;
    end
  end

  // Order and integrity
  a_track_data :
  assert property (@(posedge clk) !(aresetn && tracked_pop) || m_data == tracked_reg)
  else $error("ard_fifo: word %h left as %h", tracked_reg, m_data);

  a_track_held :
  assert property (@(posedge clk) !(aresetn && tracking_reg) || ahead_reg < count)
  else $error("ard_fifo: tracked word with %0d ahead, count %0d", ahead_reg, count);

  a_count_bound :
  assert property (@(posedge clk) !aresetn || count <= (ADDR_W + 1)'(DEPTH))
  else $error("ard_fifo: count %0d above depth", count);

  a_full_refuses :
  assert property (@(posedge clk) !(aresetn && count == (ADDR_W + 1)'(DEPTH)) || !s_ready)
  else $error("ard_fifo: ready while full");

  a_empty_quiet :
  assert property (@(posedge clk) !(aresetn && count == '0) || !m_valid)
  else $error("ard_fifo: valid while empty");

  // Progress
  a_head_shown :
  assert property (@(posedge clk) !aresetn || hidden_reg < 4'(SHOW_LIMIT))
  else $error("ard_fifo: stored word hidden for %0d cycles", hidden_reg);

endmodule
