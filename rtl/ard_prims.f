rtl/ard_ram_1rw.v
rtl/ard_ram_1r1w.v
rtl/ard_fifo.v
