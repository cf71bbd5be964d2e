// Single-port RAM with free read data

module ard_ram_1rw #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 1024,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Leave the read data undriven, so the proof gives it a free value in every cycle
endmodule
