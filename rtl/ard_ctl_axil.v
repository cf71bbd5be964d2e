// AXI4-Lite slave front end

`include "ard_defs.vh"

module ard_ctl_axil (
    input wire aclk,
    input wire aresetn,

    input  wire [`ARD_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [            31:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [`ARD_AXIL_AW-1:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [            31:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    output wire                    wr_req,
    output wire [`ARD_AXIL_AW-1:0] wr_addr,
    output wire [            31:0] wr_data,
    output wire [             3:0] wr_strb,
    input  wire                    wr_done,
    input  wire                    wr_error,

    output wire                    rd_req,
    output wire [`ARD_AXIL_AW-1:0] rd_addr,
    input  wire                    rd_done,
    input  wire [            31:0] rd_data,
    input  wire                    rd_error
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  reg                     open_reg;

  // Write channel state
  reg                     aw_held_reg;
  reg  [`ARD_AXIL_AW-1:0] aw_addr_reg;
  reg                     w_held_reg;
  reg  [            31:0] w_data_reg;
  reg  [             3:0] w_strb_reg;
  reg                     bvalid_reg;
  reg                     berror_reg;

  // Read channel state
  reg                     ar_held_reg;
  reg  [`ARD_AXIL_AW-1:0] ar_addr_reg;
  reg                     rvalid_reg;
  reg                     rerror_reg;
  reg  [            31:0] rdata_reg;

  wire                    aw_take;
  wire                    w_take;
  wire                    ar_take;

  // The protection bits carry nothing for this block
  wire                    unused_prot = &{1'b0, s_axil_awprot, s_axil_arprot};

  // Open the port one edge after reset, so the first transfer is at cycle 1
  always @(posedge aclk) begin
    if (!aresetn) begin
      open_reg <= 1'b0;
    end else begin
      open_reg <= 1'b1;
    end
  end

  // Offer ready only when idle, and never in reset
  assign s_axil_awready = aresetn && open_reg && !aw_held_reg && !bvalid_reg;
  assign s_axil_wready = aresetn && open_reg && !w_held_reg && !bvalid_reg;
  assign s_axil_bvalid = aresetn && bvalid_reg;
  assign s_axil_bresp = berror_reg ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_arready = aresetn && open_reg && !ar_held_reg && !rvalid_reg;
  assign s_axil_rvalid = aresetn && rvalid_reg;
  assign s_axil_rresp = rerror_reg ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rdata = rdata_reg;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;

  // Present a write once both halves are held
  assign wr_req = aw_held_reg && w_held_reg;
  assign wr_addr = aw_addr_reg;
  assign wr_data = w_data_reg;
  assign wr_strb = w_strb_reg;

  assign rd_req = ar_held_reg;
  assign rd_addr = ar_addr_reg;

  // Write address and data, in either order
  always @(posedge aclk) begin
    if (!aresetn) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      berror_reg  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_reg <= 1'b1;
      end else if (wr_req && wr_done) begin
        aw_held_reg <= 1'b0;
      end

      if (w_take) begin
        w_held_reg <= 1'b1;
      end else if (wr_req && wr_done) begin
        w_held_reg <= 1'b0;
      end

      if (wr_req && wr_done) begin
        bvalid_reg <= 1'b1;
        berror_reg <= wr_error;
      end else if (s_axil_bvalid && s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (aw_take) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // Read address and data
  always @(posedge aclk) begin
    if (!aresetn) begin
      ar_held_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
      rerror_reg  <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_held_reg <= 1'b1;
      end else if (rd_req && rd_done) begin
        ar_held_reg <= 1'b0;
      end

      if (rd_req && rd_done) begin
        rvalid_reg <= 1'b1;
        rerror_reg <= rd_error;
      end else if (s_axil_rvalid && s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge aclk) begin
    if (ar_take) begin
      ar_addr_reg <= s_axil_araddr;
    end
    if (rd_req && rd_done) begin
      rdata_reg <= rd_error ? 32'd0 : rd_data;
    end
  end

endmodule
