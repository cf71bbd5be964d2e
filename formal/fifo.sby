[tasks]
flops
ram

[options]
timeout 900
mode prove

[engines]
abc pdr

[script]
flops: read_slang -f rtl/ard_prims.f sva/ard_fifo_track_chk.sv fifo_formal.sv --top fifo_formal -G DEPTH=8 -G WIDTH=4
ram: read_slang -f rtl/ard_prims.f sva/ard_fifo_track_chk.sv fifo_formal.sv --top fifo_formal -G DEPTH=8 -G WIDTH=4 -G FLOP_MAX_BITS=0
prep -top fifo_formal
memory_map
opt -fast
setundef -anyseq

[files]
rtl ../rtl
sva sva
fifo_formal.sv
