// Double-banked RFC table

module ard_rfc_table #(
    parameter WIDTH  = 16,
    parameter DEPTH  = 65536,
    parameter ADDR_W = 16
) (
    input wire clk,

    input  wire              packet_valid,
    input  wire              packet_bank,
    input  wire [ADDR_W-1:0] packet_addr,
    output wire [ WIDTH-1:0] packet_data,

    input  wire              host_en,
    input  wire              host_we,
    input  wire              host_bank,
    input  wire [ADDR_W-1:0] host_addr,
    input  wire [ WIDTH-1:0] host_wdata,
    output wire [ WIDTH-1:0] host_data,

    output wire [1:0] busy
);

  wire [1:0] packet_en;
  wire [1:0] host_bank_en;
  wire [WIDTH-1:0] bank_rdata[0:1];

  reg packet_bank_reg;
  reg host_bank_reg;

  assign packet_en = {packet_valid & packet_bank, packet_valid & ~packet_bank};
  assign host_bank_en = {host_en & host_bank, host_en & ~host_bank};
  assign busy = packet_en;

  // One RAM per bank
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      ard_ram_1rw #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (packet_en[bank] | host_bank_en[bank]),
          .we   (host_bank_en[bank] & host_we),
          .addr (packet_en[bank] ? packet_addr : host_addr),
          .wdata(host_wdata),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // Steer each read back to its requester
  always @(posedge clk) begin
    packet_bank_reg <= packet_bank;
    host_bank_reg   <= host_bank;
  end

  assign packet_data = packet_bank_reg ? bank_rdata[1] : bank_rdata[0];
  assign host_data   = host_bank_reg ? bank_rdata[1] : bank_rdata[0];

endmodule
