+incdir+rtl
+incdir+dv/mutants/tests
-f rtl/ard_prims.f
rtl/ard_ctl_cmd.v
rtl/sva/ard_fifo_chk.sv
rtl/sva/ard_fifo_bind.sv
dv/mutants/tests/tb_ctl_cmd.sv
