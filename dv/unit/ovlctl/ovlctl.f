-f rtl/ard_ovl.f
-f rtl/ard_ctl.f
+incdir+dv/unit/ovlctl
rtl/sva/ard_fifo_chk.sv
rtl/sva/ard_fifo_bind.sv
rtl/sva/ard_ovl_chk.sv
rtl/sva/ard_ovl_bind.sv
rtl/sva/ard_ctl_chk.sv
rtl/sva/ard_ctl_bind.sv
dv/unit/ovlctl/ovlctl_stubs.sv
dv/unit/ovlctl/tb_ovlctl.sv
