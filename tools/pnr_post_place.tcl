# Steps after placement

# Align the port clocks, then time the reset paths
source [file join [file dirname [info script]] pnr_align_clocks.tcl]
source $::env(PNR_RESET_TCL)
