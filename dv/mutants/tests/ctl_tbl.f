+incdir+rtl
rtl/ard_ctl_tbl.v
dv/mutants/tests/tb_ctl_tbl.sv
