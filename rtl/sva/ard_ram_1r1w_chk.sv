// Simple dual-port RAM checker

module ard_ram_1r1w_chk #(
    parameter int DEPTH  = 1024,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  // Skip the first edge, because the RAM has no reset and its users' enables
  // hold their random start values until their own reset edge. The leading
  // cycle of each attempt does this without a flag or an initial value.
  a_rd_addr_range :
  assert property (@(posedge clk) 1'b1 ##1 rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("ard_ram_1r1w: read address %0d outside depth %0d", rd_addr, DEPTH);

  a_wr_addr_range :
  assert property (@(posedge clk) 1'b1 ##1 wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("ard_ram_1r1w: write address %0d outside depth %0d", wr_addr, DEPTH);

endmodule
