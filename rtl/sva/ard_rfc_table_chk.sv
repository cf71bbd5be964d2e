// RFC table RAM checker

module ard_rfc_table_chk (
    input logic       clk,
    input logic [1:0] packet_en,
    input logic [1:0] host_bank_en
);

  // At most one access per RAM per cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    one_access_per_ram :
    assert property (@(posedge clk) !(packet_en[bank] === 1'b1 && host_bank_en[bank] === 1'b1))
    else $error("rfc table: packet and host access bank %0d in one cycle", bank);
  end

endmodule
