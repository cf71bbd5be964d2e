// Parser cover points

`include "ard_defs.vh"

module ard_cover_parse (
    input logic                  aclk,
    input logic                  aresetn,
    input logic                  key_valid,
    input logic [`ARD_EXC_W-1:0] key_class,
    input logic                  key_frag,
    input logic                  key_wsok
);

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Exception classes on the key
  cp_exc_mac_error :
  cover property (key_valid && key_class == `ARD_EXC_MAC_ERROR);
  cp_exc_l2_runt :
  cover property (key_valid && key_class == `ARD_EXC_L2_RUNT);
  cp_exc_non_ip :
  cover property (key_valid && key_class == `ARD_EXC_NON_IP);
  cp_exc_ipv4_hdr :
  cover property (key_valid && key_class == `ARD_EXC_IPV4_HDR);
  cp_exc_ipv6_hdr :
  cover property (key_valid && key_class == `ARD_EXC_IPV6_HDR);
  cp_exc_ipv6_ext :
  cover property (key_valid && key_class == `ARD_EXC_IPV6_EXT);
  cp_exc_l3_trunc :
  cover property (key_valid && key_class == `ARD_EXC_L3_TRUNC);
  cp_exc_l4_trunc :
  cover property (key_valid && key_class == `ARD_EXC_L4_TRUNC);
  cp_exc_tcp_hdr :
  cover property (key_valid && key_class == `ARD_EXC_TCP_HDR);
  cp_exc_late :
  cover property (key_valid && key_class == `ARD_EXC_LATE);

  // Parsed keys of note
  cp_key_fragment :
  cover property (key_valid && key_class == `ARD_EXC_NONE && key_frag);
  cp_key_wscale :
  cover property (key_valid && key_class == `ARD_EXC_NONE && key_wsok);

endmodule
