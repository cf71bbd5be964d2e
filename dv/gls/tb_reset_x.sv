// Netlist reset from unknown state

`timescale 1ns / 1ps

module tb_reset_x;
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 200;

  logic aclk = 1'b0;
  logic aresetn = 1'b0;

  // Inputs that the block may not trust while their valid is low
  logic [511:0] s_axis0_tdata = 'x;
  logic [63:0] s_axis0_tkeep = 'x;
  logic s_axis0_tlast = 1'bx;
  logic s_axis0_tuser = 1'bx;
  logic [511:0] s_axis1_tdata = 'x;
  logic [63:0] s_axis1_tkeep = 'x;
  logic s_axis1_tlast = 1'bx;
  logic s_axis1_tuser = 1'bx;
  logic [11:0] s_axil_awaddr = 'x;
  logic [2:0] s_axil_awprot = 'x;
  logic [31:0] s_axil_wdata = 'x;
  logic [3:0] s_axil_wstrb = 'x;
  logic [11:0] s_axil_araddr = 'x;
  logic [2:0] s_axil_arprot = 'x;

  // Handshake inputs held idle
  logic s_axis0_tvalid = 1'b0;
  logic s_axis1_tvalid = 1'b0;
  logic m_axis_log_tready = 1'b0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_bready = 1'b0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_rready = 1'b0;

  wire s_axis0_tready;
  wire s_axis1_tready;
  wire [511:0] m_axis0_tdata;
  wire [63:0] m_axis0_tkeep;
  wire m_axis0_tlast;
  wire m_axis0_tuser;
  wire m_axis0_tvalid;
  wire [511:0] m_axis1_tdata;
  wire [63:0] m_axis1_tkeep;
  wire m_axis1_tlast;
  wire m_axis1_tuser;
  wire m_axis1_tvalid;
  wire [511:0] m_axis_log_tdata;
  wire [63:0] m_axis_log_tkeep;
  wire m_axis_log_tlast;
  wire m_axis_log_tvalid;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire irq;

  always #1 aclk = ~aclk;

  ard_top dut (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .s_axis0_tdata    (s_axis0_tdata),
      .s_axis0_tkeep    (s_axis0_tkeep),
      .s_axis0_tlast    (s_axis0_tlast),
      .s_axis0_tuser    (s_axis0_tuser),
      .s_axis0_tvalid   (s_axis0_tvalid),
      .s_axis0_tready   (s_axis0_tready),
      .s_axis1_tdata    (s_axis1_tdata),
      .s_axis1_tkeep    (s_axis1_tkeep),
      .s_axis1_tlast    (s_axis1_tlast),
      .s_axis1_tuser    (s_axis1_tuser),
      .s_axis1_tvalid   (s_axis1_tvalid),
      .s_axis1_tready   (s_axis1_tready),
      .m_axis0_tdata    (m_axis0_tdata),
      .m_axis0_tkeep    (m_axis0_tkeep),
      .m_axis0_tlast    (m_axis0_tlast),
      .m_axis0_tuser    (m_axis0_tuser),
      .m_axis0_tvalid   (m_axis0_tvalid),
      .m_axis1_tdata    (m_axis1_tdata),
      .m_axis1_tkeep    (m_axis1_tkeep),
      .m_axis1_tlast    (m_axis1_tlast),
      .m_axis1_tuser    (m_axis1_tuser),
      .m_axis1_tvalid   (m_axis1_tvalid),
      .m_axis_log_tdata (m_axis_log_tdata),
      .m_axis_log_tkeep (m_axis_log_tkeep),
      .m_axis_log_tlast (m_axis_log_tlast),
      .m_axis_log_tvalid(m_axis_log_tvalid),
      .m_axis_log_tready(m_axis_log_tready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq              (irq)
  );

  // Control outputs in a fixed order for the report
  wire [12:0] control = {
    s_axis0_tready,
    s_axis1_tready,
    m_axis0_tvalid,
    m_axis0_tlast,
    m_axis1_tvalid,
    m_axis1_tlast,
    m_axis_log_tvalid,
    m_axis_log_tlast,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };
  wire [13:0] watched = {control, irq};
  wire [9:0] handshake = {
    s_axis0_tready,
    s_axis1_tready,
    m_axis0_tvalid,
    m_axis1_tvalid,
    m_axis_log_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  int errors = 0;

  // Hold reset, release it, then watch every control output
  initial begin
    $display("reset_x: holding aresetn low for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge aclk);
    #0.1 aresetn = 1'b1;
    $display("reset_x: reset released, checking %0d cycles", CheckCycles);
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge aclk);
      if ($isunknown(watched)) begin
        errors++;
        if (errors <= 10) begin
          $display("reset_x: cycle %0d control outputs %b (tready0 tready1 tvalid0 tlast0 tvalid1 tlast1 log_tvalid log_tlast awready wready bvalid arready rvalid irq)",
                   cycle, watched);
        end
      end
    end
    if (errors != 0) begin
      $error("reset_x: FAIL, control outputs unknown in %0d of %0d cycles", errors, CheckCycles);
    end else begin
      $display("reset_x: PASS, every control output known for %0d cycles after reset", CheckCycles);
    end
    $finish;
  end

  // Check the reset value in the last reset cycle
  initial begin
    repeat (ResetCycles - 1) @(posedge aclk);
    @(negedge aclk);
    if (handshake !== 10'b0) begin
      $display("reset_x: in reset, ready and valid outputs %b", handshake);
      $error("reset_x: FAIL, a ready or valid output is not low in reset");
    end
  end

endmodule
