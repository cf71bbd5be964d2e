[tasks]
prove

[options]
timeout 900
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -f rtl/ard_verdict.f sva/ard_verdict_line_chk.sv vline_formal.sv --top vline_formal
prep -top vline_formal
opt -fast
setundef -anyseq

[files]
rtl ../rtl
sva sva
vline_formal.sv
