// Simulation model of fakeregfile_128x64

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem_reg[0:127];

  // Read data is only defined after a read cycle
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_reg[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

  // Write the bits selected by the mask
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
