// Label level RAM checker

module ard_label_level_chk (
    input logic clk,
    input logic aresetn,

    input logic       in_valid,
    input logic       host_en,
    input logic       host_we,
    input logic [1:0] packet_en,
    input logic [1:0] host_bank_en
);

  // At most one access per RAM per cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    one_access_per_ram :
    assert property (@(posedge clk) disable iff (!$sampled(
        aresetn
    )) !(packet_en[bank] && host_bank_en[bank]))
    else $error("label level: packet and host access bank %0d in one cycle", bank);
  end

  // A host read returns through the node register, which a packet must not share
  read_in_free_cycle :
  assert property (@(posedge clk) disable iff (!$sampled(
      aresetn
  )) host_en && !host_we |-> !in_valid)
  else $error("label level: host read beside a packet");

endmodule
