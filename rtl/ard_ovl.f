+incdir+rtl
rtl/ard_ovl_match.v
rtl/ard_ovl_min.v
rtl/ard_ovl.v
