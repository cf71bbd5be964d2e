// Host table port driver

`include "ard_defs.vh"

interface tbl_port_if (
    input logic aclk,
    input logic aresetn
);

  typedef logic [`ARD_TBL_DATA_W-1:0] data_t;

  logic                       tbl_req = 1'b0;
  logic                       tbl_we = 1'b0;
  logic                       tbl_bank = 1'b0;
  logic [     `ARD_TBL_W-1:0] tbl_id = '0;
  logic [`ARD_TBL_ADDR_W-1:0] tbl_addr = '0;
  logic [`ARD_TBL_DATA_W-1:0] tbl_wdata = '0;
  logic                       tbl_ack;
  logic [`ARD_TBL_DATA_W-1:0] tbl_rdata;

  // Drive a request right after a clock edge and return right after the edge
  // that saw its ack, so that calls can follow back to back
  task automatic access (input bit we, input bit bank, input bit [`ARD_TBL_W-1:0] id,
                         input int addr, input data_t wdata, output data_t rdata);
    tbl_req   <= 1'b1;
    tbl_we    <= we;
    tbl_bank  <= bank;
    tbl_id    <= id;
    tbl_addr  <= `ARD_TBL_ADDR_W'(addr);
    tbl_wdata <= wdata;
    do @(posedge aclk); while (!(tbl_ack && aresetn));
    rdata = tbl_rdata;
  endtask

  task automatic release_port();
    tbl_req <= 1'b0;
    @(posedge aclk);
  endtask

  // Hold a request the unit must not serve and watch that no ack comes
  task automatic expect_no_ack(input bit [`ARD_TBL_W-1:0] id, input int cycles, output bit acked);
    acked = 1'b0;
    tbl_req  <= 1'b1;
    tbl_we   <= 1'b0;
    tbl_id   <= id;
    tbl_addr <= '0;
    repeat (cycles) begin
      @(posedge aclk);
      acked |= tbl_ack;
    end
    release_port();
  endtask

endinterface
