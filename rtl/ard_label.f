+incdir+rtl
rtl/ard_ram_1rw.v
rtl/ard_label_level.v
rtl/ard_label_lane.v
rtl/ard_label.v
