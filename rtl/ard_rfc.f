+incdir+rtl
rtl/ard_ram_1rw.v
rtl/ard_rfc_table.v
rtl/ard_rfc.v
