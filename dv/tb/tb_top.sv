// Top-level testbench

`include "ard_defs.vh"

module tb_top #(
    // Table sizes of the design, full by default
    parameter int FT_BUCKETS      = `ARD_FT_BUCKETS,
    parameter int FT_WAYS         = `ARD_FT_WAYS,
    parameter int LBL_L3_DEPTH    = `ARD_LBL_L3_NODES,
    parameter int LBL_L4_DEPTH    = `ARD_LBL_L4_NODES,
    parameter int RFC_PORT_DEPTH  = `ARD_PH0_PORT_DEPTH,
    parameter int RFC_PROTO_DEPTH = `ARD_PH0_PROTO_DEPTH,
    parameter int RFC_T1_DEPTH    = `ARD_T1_DEPTH,
    parameter int RFC_T2_DEPTH    = `ARD_T2_DEPTH,
    parameter int RFC_T3_DEPTH    = `ARD_T3_DEPTH,
    parameter int OVL_RULES       = `ARD_OVL_RULES,
    parameter int CNT_RULES       = `ARD_NUM_RULES
);
  import tb_pkg::*;

  // Half a cycle per time unit, since the checks count cycles
  localparam int HalfPeriod = 1;
  localparam longint DefaultMaxCycles = 20_000_000;
  localparam int DefaultResetCycles = 8;

  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  logic irq;

  always #(HalfPeriod) aclk = ~aclk;

  tb_axis_if s_axis0 ();
  tb_axis_if s_axis1 ();
  tb_axis_if m_axis0 ();
  tb_axis_if m_axis1 ();
  tb_axis_if m_axis_log ();
  tb_axil_if s_axil ();

  assign m_axis0.tready = 1'b0;
  assign m_axis1.tready = 1'b0;

  // Hand the sizes over in a sized build only, because the netlist of the
  // top that the same testbench runs has no parameters
  ard_top
`ifdef TB_SIZED
  #(
      .FT_BUCKETS     (FT_BUCKETS),
      .FT_WAYS        (FT_WAYS),
      .LBL_L3_DEPTH   (LBL_L3_DEPTH),
      .LBL_L4_DEPTH   (LBL_L4_DEPTH),
      .RFC_PORT_DEPTH (RFC_PORT_DEPTH),
      .RFC_PROTO_DEPTH(RFC_PROTO_DEPTH),
      .RFC_T1_DEPTH   (RFC_T1_DEPTH),
      .RFC_T2_DEPTH   (RFC_T2_DEPTH),
      .RFC_T3_DEPTH   (RFC_T3_DEPTH),
      .OVL_RULES      (OVL_RULES),
      .CNT_RULES      (CNT_RULES)
  )
`endif
  dut (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .s_axis0_tdata    (s_axis0.tdata),
      .s_axis0_tkeep    (s_axis0.tkeep),
      .s_axis0_tlast    (s_axis0.tlast),
      .s_axis0_tuser    (s_axis0.tuser),
      .s_axis0_tvalid   (s_axis0.tvalid),
      .s_axis0_tready   (s_axis0.tready),
      .s_axis1_tdata    (s_axis1.tdata),
      .s_axis1_tkeep    (s_axis1.tkeep),
      .s_axis1_tlast    (s_axis1.tlast),
      .s_axis1_tuser    (s_axis1.tuser),
      .s_axis1_tvalid   (s_axis1.tvalid),
      .s_axis1_tready   (s_axis1.tready),
      .m_axis0_tdata    (m_axis0.tdata),
      .m_axis0_tkeep    (m_axis0.tkeep),
      .m_axis0_tlast    (m_axis0.tlast),
      .m_axis0_tuser    (m_axis0.tuser),
      .m_axis0_tvalid   (m_axis0.tvalid),
      .m_axis1_tdata    (m_axis1.tdata),
      .m_axis1_tkeep    (m_axis1.tkeep),
      .m_axis1_tlast    (m_axis1.tlast),
      .m_axis1_tuser    (m_axis1.tuser),
      .m_axis1_tvalid   (m_axis1.tvalid),
      .m_axis_log_tdata (m_axis_log.tdata),
      .m_axis_log_tkeep (m_axis_log.tkeep),
      .m_axis_log_tlast (m_axis_log.tlast),
      .m_axis_log_tvalid(m_axis_log.tvalid),
      .m_axis_log_tready(m_axis_log.tready),
      .s_axil_awaddr    (s_axil.awaddr),
      .s_axil_awprot    (s_axil.awprot),
      .s_axil_awvalid   (s_axil.awvalid),
      .s_axil_awready   (s_axil.awready),
      .s_axil_wdata     (s_axil.wdata),
      .s_axil_wstrb     (s_axil.wstrb),
      .s_axil_wvalid    (s_axil.wvalid),
      .s_axil_wready    (s_axil.wready),
      .s_axil_bresp     (s_axil.bresp),
      .s_axil_bvalid    (s_axil.bvalid),
      .s_axil_bready    (s_axil.bready),
      .s_axil_araddr    (s_axil.araddr),
      .s_axil_arprot    (s_axil.arprot),
      .s_axil_arvalid   (s_axil.arvalid),
      .s_axil_arready   (s_axil.arready),
      .s_axil_rdata     (s_axil.rdata),
      .s_axil_rresp     (s_axil.rresp),
      .s_axil_rvalid    (s_axil.rvalid),
      .s_axil_rready    (s_axil.rready),
      .irq              (irq)
  );

  tb_axis_driver driver0;
  tb_axis_driver driver1;
  tb_axis_monitor monitor0;
  tb_axis_monitor monitor1;
  tb_log_monitor log_monitor;
  tb_axil_master master;

  longint cycle = -1;
  longint max_cycles = DefaultMaxCycles;
  int reset_edges = 0;
  int reset_left = 0;
  bit finished = 1'b0;

  // Host request from the C test
  int kind;
  int addr;
  int data;
  int strb;
  int option;
  int resp;
  int rdata;

  initial begin
    int seed;
    string test_name;
    string case_dir;
    string source_dir;
    int init_done_cycle;
    int scan_start_cycle;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "build/tb/cases";
    if (!$value$plusargs("sources=%s", source_dir)) source_dir = "dv/tests/cases";
    void'($value$plusargs("max_cycles=%d", max_cycles));

    // Set the model's start-up times for a design built with smaller tables
    if ($value$plusargs("init_done_cycle=%d", init_done_cycle) &&
        $value$plusargs("scan_start_cycle=%d", scan_start_cycle)) begin
      tb_dpi_sizes(init_done_cycle, scan_start_cycle);
    end

    driver0 = new(s_axis0, 0);
    driver1 = new(s_axis1, 1);
    monitor0 = new(m_axis0, 0);
    monitor1 = new(m_axis1, 1);
    log_monitor = new(m_axis_log);
    master = new(s_axil);
    driver0.idle();
    driver1.idle();
    master.idle();
    m_axis_log.tready = 1'b0;

    // Hold the power-up reset for reset_cycles edges, 8 unless set
    reset_left = DefaultResetCycles;
    void'($value$plusargs("reset_cycles=%d", reset_left));
    if (reset_left < 1) $fatal(1, "reset_cycles must be at least 1");

    if (tb_dpi_init(seed, test_name, case_dir, source_dir) != 0) begin
      $fatal(1, "testbench set-up failed");
    end
  end

  // Every edge, in a fixed order: number it, check the outputs, serve the
  // host, then drive the inputs of the next cycle
  always @(posedge aclk) begin
    bit hold_inputs;

    if (aresetn) begin
      cycle = cycle + 1;
      reset_edges = 0;
    end else begin
      cycle = -1;
      reset_edges++;
    end
    tb_edge(cycle);

    check_outputs();
    monitor0.step(cycle);
    monitor1.step(cycle);
    log_monitor.sample(cycle);

    // Hold or release reset, or serve the host
    kind = ReqNone;
    if (reset_left > 0) begin
      reset_left--;
      aresetn <= (reset_left == 0);
    end else if (!finished) begin
      if (master.busy && master.step(cycle, resp, rdata)) begin
        tb_host_reply(resp, rdata, master.accept_cycle, cycle);
      end
      if (!master.busy) begin
        tb_host_step(cycle, irq, kind, addr, data, strb, option);
        case (kind)
          ReqWrite, ReqRead: master.start(kind, addr, data, strb, option);
          ReqReset: begin
            reset_left = (data > 0) ? data : 1;
            aresetn <= 1'b0;
            master.idle();
          end
          ReqDone: finished = 1'b1;
          default: ;
        endcase
      end
    end

    // No beat in a reset cycle nor in cycle 0
    hold_inputs = (cycle < 0) || (reset_left > 0);
    log_monitor.drive(cycle, hold_inputs);
    driver0.step(cycle, hold_inputs);
    driver1.step(cycle, hold_inputs);

    if (finished) begin
      int errors;
      errors = tb_final();
      if (errors != 0) $fatal(1, "test failed with %0d errors", errors);
      $finish;
    end
    if (cycle > max_cycles) begin
      tb_fail_sv($sformatf("cycle limit %0d reached", max_cycles));
      void'(tb_final());
      $fatal(1, "cycle limit reached");
    end
  end

  // Ready and valid outputs are low in reset and known out of it
  function automatic void check_outputs();
    logic [9:0] flags;
    flags = {
      s_axis0.tready,
      s_axis1.tready,
      m_axis0.tvalid,
      m_axis1.tvalid,
      m_axis_log.tvalid,
      s_axil.awready,
      s_axil.wready,
      s_axil.bvalid,
      s_axil.arready,
      s_axil.rvalid
    };
    if (cycle < 0 && reset_edges > 1 && flags !== '0) begin
      tb_fail_sv($sformatf("ready or valid output not low in reset: %b", flags));
    end
    if (cycle >= 0 && $isunknown({flags, irq})) begin
      tb_fail_sv($sformatf("control output unknown at cycle %0d: %b", cycle, {flags, irq}));
    end
  endfunction

endmodule
