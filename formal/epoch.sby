[tasks]
prove

[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
# The RAMs are replaced by a wrapper with free read data, because the
# property concerns which bank is read and never what it holds.
read_slang -I rtl rtl/ard_label_level.v rtl/ard_label_lane.v rtl/ard_label.v rtl/ard_rfc_table.v rtl/ard_rfc.v ram_free.sv sva/ard_label_epoch_chk.sv sva/ard_label_epoch_bind.sv sva/ard_rfc_epoch_chk.sv sva/ard_rfc_epoch_bind.sv epoch_formal.sv --top epoch_formal
prep -top epoch_formal
flatten
opt -fast
setundef -undriven -anyseq

[files]
rtl ../rtl
sva sva
ram_free.sv
epoch_formal.sv
