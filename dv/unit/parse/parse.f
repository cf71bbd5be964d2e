-f rtl/ard_parse.f
rtl/sva/ard_parse_chk.sv
rtl/sva/ard_parse_ext_chk.sv
rtl/sva/ard_parse_bind.sv
dv/unit/parse/tb_parse.sv
