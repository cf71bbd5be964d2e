-f rtl/ard_prims.f
rtl/sva/ard_fifo_chk.sv
rtl/sva/ard_fifo_bind.sv
rtl/sva/ard_ram_1rw_chk.sv
rtl/sva/ard_ram_1r1w_chk.sv
rtl/sva/ard_ram_bind.sv
dv/unit/prims/prims_fifo_env.sv
dv/unit/prims/prims_ram_1rw_env.sv
dv/unit/prims/prims_ram_1r1w_env.sv
dv/unit/prims/tb_prims.sv
