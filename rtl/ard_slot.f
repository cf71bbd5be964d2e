+incdir+rtl
-f rtl/ard_prims.f
rtl/ard_slot_keyq.v
rtl/ard_slot.v
