+incdir+rtl
+incdir+dv/mutants/tests
rtl/ard_ctl_tbl.v
dv/mutants/tests/tb_ctl_tbl.sv
