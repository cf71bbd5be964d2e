# Slot and verdict smoke test, in both RAM configurations and from random
# start values in the four-state simulator

TESTS += slotvd slotvd_macros slotvd_4state

$(eval $(call verilator_test,slotvd,tb_slotvd,dv/unit/slotvd/slotvd.f))
$(eval $(call verilator_test,slotvd_macros,tb_slotvd,dv/unit/slotvd/slotvd.f,,$(RAM_MACRO_FLAGS)))
$(eval $(call four_state_test,slotvd_4state,tb_slotvd,dv/unit/slotvd/slotvd.f))
