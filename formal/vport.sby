[tasks]
line
ring
merge merge_reach xlate: free_ring

[options]
line:
mode prove
depth 4
timeout 900
--
ring:
mode prove
depth 2
timeout 900
--
merge:
mode prove
depth 4
timeout 900
--
merge_reach:
mode cover
depth 100
vcd off
timeout 900
--
xlate:
mode prove
depth 5
timeout 1800
--

[engines]
smtbmc yices

[script]
line: read_slang -f rtl/ard_verdict.f sva/ard_verdict_line_chk.sv vport_formal.sv --top vport_formal -G CHECK="line"
ring: read_slang -f rtl/ard_verdict.f sva/ard_verdict_ring_chk.sv vport_formal.sv --top vport_formal -G CHECK="ring"
merge: read_slang -f rtl/ard_verdict.f rtl/sva/ard_verdict_merge_chk.sv vport_formal.sv --top vport_formal -G CHECK="merge"
merge_reach: read_slang -f rtl/ard_verdict.f rtl/sva/ard_verdict_merge_chk.sv vport_formal.sv --top vport_formal -G CHECK="merge"
xlate: read_slang -f rtl/ard_verdict.f rtl/sva/ard_verdict_xlate_chk.sv vport_formal.sv --top vport_formal -G CHECK="xlate"
prep -top vport_formal
# Keep the whole port for the delay line proof, at the real L and beat width
line: opt -fast
line: setundef -anyseq
# The delay line proof covers the beats, so the other proofs cut the line's
# read data to free values and its RAM drops out. The merge and translation
# proofs cut the ring word as well, which the ring proof covers.
ring: cutpoint w:u_port.line_rd_data
free_ring: cutpoint w:u_port.line_rd_data w:u_port.ring_word
~line: opt_clean
~line: flatten
# Read the ring by a word select instead of a shift over all its bits
ring: peepopt
~line: memory_map
~line: opt -fast
# Turn the out-of-range reads of the ring into free values
ring: techmap t:$shiftx
ring: opt -fast
~line: setundef -undriven -anyseq

[files]
rtl ../rtl
sva sva
vport_formal.sv
