// Single-port RAM checker

module ard_ram_1rw_chk #(
    parameter int DEPTH  = 1024,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  // Skip the first edge, because the RAM has no reset and its users' enables
  // hold their random start values until their own reset edge. The leading
  // cycle of each attempt does this without a flag or an initial value.
  a_addr_range :
  assert property (@(posedge clk) 1'b1 ##1 en |-> 32'(addr) < DEPTH)
  else $error("ard_ram_1rw: address %0d outside depth %0d", addr, DEPTH);

  a_we_known :
  assert property (@(posedge clk) 1'b1 ##1 en |-> !$isunknown(we))
  else $error("ard_ram_1rw: unknown write enable");

endmodule
