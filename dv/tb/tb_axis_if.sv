// Stream interface

interface tb_axis_if;
  logic [511:0] tdata;
  logic [ 63:0] tkeep;
  logic         tlast;
  logic         tuser;
  logic         tvalid;
  logic         tready;
endinterface
