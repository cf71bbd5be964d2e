# Equivalence of row m17

[gold]
read_verilog -I@GOLD@/rtl @GOLD@/rtl/ard_label_level.v @GOLD@/rtl/ard_label_lane.v
read_verilog -lib -I@GOLD@/rtl @GOLD@/rtl/ard_ram_1rw.v
prep -top ard_label_lane -flatten

[gate]
read_verilog -I@GATE@/rtl @GATE@/rtl/ard_label_level.v @GATE@/rtl/ard_label_lane.v
read_verilog -lib -I@GATE@/rtl @GATE@/rtl/ard_ram_1rw.v
prep -top ard_label_lane -flatten

# Leave the bank beside each valid bit unmatched, so that it is compared
# only where it reaches an output, a RAM pin or the read bank
[match *]
gold-nomatch l2_bank
gold-nomatch l3_bank
gold-nomatch l4_bank
gold-nomatch result_bank
gold-nomatch u_level*.out_bank_reg
gold-nomatch u_level*.in_bank
gold-nomatch u_level*.bank_reg

# Keep the valid and bank pipeline in one partition, so that its registers
# leave reset together, and give every other net a partition of its own
[collect *]
join *
group /.*valid.*|.*packet_en|.*busy|.*read_bank_reg|bank_reg|.*host_bank_en|u_level[234]\.node_reg/

[strategy sby]
use sby
depth 4
engine smtbmc yices
