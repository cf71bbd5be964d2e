+incdir+rtl
rtl/ard_parse_head.v
rtl/ard_parse_ext_step.v
rtl/ard_parse_ext.v
rtl/ard_parse_opt.v
rtl/ard_parse_l4.v
rtl/ard_parse.v
