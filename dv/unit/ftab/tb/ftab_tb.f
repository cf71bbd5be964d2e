+incdir+rtl
-f rtl/ard_prims.f
rtl/ard_hash.v
rtl/ard_state.v
rtl/ard_ftab_look.v
rtl/ard_ftab_fix.v
rtl/ard_ftab_cand.v
rtl/ard_ftab_cmp.v
rtl/ard_ftab_xcmp.v
rtl/ard_ftab_precheck.v
rtl/ard_ftab_place.v
rtl/ard_ftab_upd.v
rtl/ard_ftab_merge.v
rtl/ard_ftab_out.v
rtl/ard_ftab_delay.v
rtl/ard_ftab_store.v
rtl/ard_ftab_ctx.v
rtl/ard_ftab_fwd.v
rtl/ard_ftab.v
rtl/sva/ard_fifo_chk.sv
rtl/sva/ard_fifo_bind.sv
rtl/sva/ard_ram_1rw_chk.sv
rtl/sva/ard_ram_1r1w_chk.sv
rtl/sva/ard_ram_bind.sv
rtl/sva/ard_ftab_chk.sv
rtl/sva/ard_ftab_bind.sv
dv/unit/ftab/tb/tb_ftab.sv
