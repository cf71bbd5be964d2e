// Testbench classes

package tb_pkg;

  // Host request kinds, as in tb_env.h
  localparam int ReqNone = 0;
  localparam int ReqWrite = 1;
  localparam int ReqRead = 2;
  localparam int ReqReset = 3;
  localparam int ReqDone = 4;

  import "DPI-C" context function int tb_dpi_init(
    input int    seed,
    input string test_name,
    input string case_dir,
    input string source_dir
  );
  import "DPI-C" function void tb_dpi_sizes(
    input int init_done_cycle,
    input int scan_start_cycle
  );
  import "DPI-C" function void tb_edge(input longint cycle);
  import "DPI-C" function void tb_host_step(
    input  longint cycle,
    input  bit     irq,
    output int     kind,
    output int     addr,
    output int     data,
    output int     strb,
    output int     option
  );
  import "DPI-C" function void tb_host_reply(
    input int     resp,
    input int     rdata,
    input longint accept_cycle,
    input longint reply_cycle
  );
  import "DPI-C" function void tb_drv_beat(
    input  int             port,
    input  longint         cycle,
    output bit             valid,
    output bit     [511:0] data,
    output bit     [ 63:0] keep,
    output bit             last,
    output bit             user
  );
  import "DPI-C" function void tb_mon_beat(
    input int             port,
    input longint         cycle,
    input bit             valid,
    input bit     [511:0] data,
    input bit     [ 63:0] keep,
    input bit             last,
    input bit             user
  );
  import "DPI-C" function bit tb_log_ready(input longint cycle);
  import "DPI-C" function void tb_log_beat(
    input longint         cycle,
    input bit     [511:0] data,
    input bit     [ 63:0] keep,
    input bit             last
  );
  import "DPI-C" function void tb_fail_sv(input string text);
  import "DPI-C" function int tb_final();

  // Input stream driver
  class tb_axis_driver;
    virtual tb_axis_if vif;
    int port;

    function new(virtual tb_axis_if vif, int port);
      this.vif  = vif;
      this.port = port;
    endfunction

    function void idle();
      vif.tvalid <= 1'b0;
      vif.tdata  <= '0;
      vif.tkeep  <= '0;
      vif.tlast  <= 1'b0;
      vif.tuser  <= 1'b0;
    endfunction

    // Check this edge, then drive the beat of the next cycle
    function void step(longint cycle, bit hold);
      bit valid;
      bit [511:0] data;
      bit [63:0] keep;
      bit last;
      bit user;

      if (cycle >= 0 && vif.tvalid === 1'b1 && vif.tready !== 1'b1) begin
        tb_fail_sv($sformatf("s_axis%0d: beat not taken at cycle %0d", port, cycle));
      end
      if (cycle >= 1 && vif.tready !== 1'b1) begin
        tb_fail_sv($sformatf("s_axis%0d: tready low at cycle %0d", port, cycle));
      end

      if (hold) begin
        idle();
        return;
      end
      tb_drv_beat(port, cycle + 1, valid, data, keep, last, user);
      vif.tvalid <= valid;
      vif.tdata  <= data;
      vif.tkeep  <= keep;
      vif.tlast  <= last;
      vif.tuser  <= user;
    endfunction
  endclass

  // Output stream monitor
  class tb_axis_monitor;
    virtual tb_axis_if vif;
    int port;

    function new(virtual tb_axis_if vif, int port);
      this.vif  = vif;
      this.port = port;
    endfunction

    function void step(longint cycle);
      if (cycle < 0 || $isunknown(vif.tvalid)) return;
      tb_mon_beat(port, cycle, vif.tvalid, vif.tdata, vif.tkeep, vif.tlast, vif.tuser);
    endfunction
  endclass

  // Log stream receiver
  class tb_log_monitor;
    virtual tb_axis_if vif;
    bit held;
    logic [511:0] held_data;
    logic [63:0] held_keep;
    logic held_last;

    function new(virtual tb_axis_if vif);
      this.vif = vif;
      held     = 1'b0;
    endfunction

    // Take the beat of this edge before the host can request a reset,
    // which forgets the packets that the beat belongs to
    function void sample(longint cycle);
      if (cycle < 0 || $isunknown(vif.tvalid)) begin
        held = 1'b0;
        return;
      end

      // Check that a stalled beat stays put
      if (held && (vif.tvalid !== 1'b1 || vif.tdata !== held_data ||
                   vif.tkeep !== held_keep || vif.tlast !== held_last)) begin
        tb_fail_sv($sformatf("m_axis_log: stalled beat changed at cycle %0d", cycle));
      end
      held = vif.tvalid && !vif.tready;
      held_data = vif.tdata;
      held_keep = vif.tkeep;
      held_last = vif.tlast;

      if (vif.tvalid && vif.tready) begin
        tb_log_beat(cycle, vif.tdata, vif.tkeep, vif.tlast);
      end
    endfunction

    // Drive tready for the next edge
    function void drive(longint cycle, bit hold);
      if (cycle < 0 || $isunknown(vif.tvalid)) begin
        vif.tready <= 1'b0;
      end else begin
        vif.tready <= hold ? 1'b0 : tb_log_ready(cycle + 1);
      end
    endfunction
  endclass

  // Register bus master, one transfer at a time
  class tb_axil_master;
    virtual tb_axil_if vif;
    bit busy;
    bit write;
    bit addr_done;
    bit data_done;
    bit second_pending;
    int ready_delay;
    int wait_count;
    longint accept_cycle;

    // Response held from the previous edge, which must not change
    bit response_held;
    logic [31:0] held_rdata;
    logic [1:0] held_resp;

    function new(virtual tb_axil_if vif);
      this.vif = vif;
      busy     = 1'b0;
    endfunction

    function void idle();
      busy = 1'b0;
      vif.awvalid <= 1'b0;
      vif.awaddr  <= '0;
      vif.awprot  <= '0;
      vif.wvalid  <= 1'b0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.bready  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.araddr  <= '0;
      vif.arprot  <= '0;
      vif.rready  <= 1'b0;
    endfunction

    // Option bits [1:0] give the order (0 address and data together,
    // 1 address first, 2 data first) and bits [7:4] the cycles before
    // bready or rready rises
    function void start(int kind, int addr, int data, int strb, int option);
      busy = 1'b1;
      write = (kind == ReqWrite);
      addr_done = 1'b0;
      data_done = !write;
      ready_delay = (option >> 4) & 15;
      wait_count = 0;
      accept_cycle = -1;
      response_held = 1'b0;
      vif.bready <= write && ready_delay == 0;
      vif.rready <= !write && ready_delay == 0;
      if (write) begin
        vif.awaddr  <= addr[11:0];
        vif.wdata   <= data;
        vif.wstrb   <= strb[3:0];
        vif.awvalid <= (option & 3) != 2;
        vif.wvalid  <= (option & 3) != 1;
        second_pending = (option & 3) != 0;
      end else begin
        vif.araddr  <= addr[11:0];
        vif.arvalid <= 1'b1;
        second_pending = 1'b0;
      end
    endfunction

    // Returns 1 when the response was taken at this edge
    function bit step(longint cycle, output int resp, output int rdata);
      resp  = 0;
      rdata = 0;
      if (!busy) return 1'b0;

      // A response waiting for ready stays as it was
      if (response_held) begin
        if (write ? (vif.bvalid !== 1'b1 || vif.bresp !== held_resp)
                  : (vif.rvalid !== 1'b1 || vif.rresp !== held_resp ||
                     vif.rdata !== held_rdata)) begin
          tb_fail_sv($sformatf("axil: response changed before ready at cycle %0d", cycle));
        end
      end
      response_held = write ? (vif.bvalid && !vif.bready) : (vif.rvalid && !vif.rready);
      held_resp = write ? vif.bresp : vif.rresp;
      held_rdata = vif.rdata;

      // Address and data handshakes
      if (write) begin
        if (vif.awvalid && vif.awready) begin
          addr_done = 1'b1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          data_done = 1'b1;
          vif.wvalid <= 1'b0;
        end
        if (second_pending && (addr_done || data_done)) begin
          second_pending = 1'b0;
          if (!addr_done) vif.awvalid <= 1'b1;
          if (!data_done) vif.wvalid <= 1'b1;
        end
      end else if (vif.arvalid && vif.arready) begin
        addr_done = 1'b1;
        vif.arvalid <= 1'b0;
      end
      if (addr_done && data_done && accept_cycle < 0) begin
        accept_cycle = cycle;
      end

      // Response handshake
      if (write && vif.bvalid && vif.bready) begin
        resp = int'(vif.bresp);
        idle();
        return 1'b1;
      end
      if (!write && vif.rvalid && vif.rready) begin
        resp  = int'(vif.rresp);
        rdata = int'(vif.rdata);
        idle();
        return 1'b1;
      end
      if ((write ? vif.bvalid : vif.rvalid) === 1'b1) begin
        if (!addr_done || !data_done) begin
          tb_fail_sv($sformatf("axil: response before the request at cycle %0d", cycle));
        end
        wait_count++;
        if (wait_count >= ready_delay) begin
          if (write) vif.bready <= 1'b1;
          else vif.rready <= 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

endpackage
