# Overlay and control smoke test, and the same from random start values in
# the four-state simulator

TESTS += ovlctl ovlctl_4state

$(eval $(call verilator_test,ovlctl,tb_ovlctl,dv/unit/ovlctl/ovlctl.f))
$(eval $(call four_state_test,ovlctl_4state,tb_ovlctl,dv/unit/ovlctl/ovlctl.f))
