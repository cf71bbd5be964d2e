[tasks]
forward
forward_deep
forward_proxy
forward7
keep
seq
seq7
seq_proxy
proxy_p2
codes
epoch
reach
reach_proxy

[options]
forward:
mode bmc
depth 14
--
forward_deep:
mode bmc
depth 15
--
forward7:
mode bmc
depth 17
--
forward_proxy:
mode bmc
depth 14
--
keep:
mode bmc
depth 18
--
seq:
mode bmc
depth 17
--
seq7:
mode bmc
depth 20
--
seq_proxy:
mode bmc
depth 19
vcd_sim on
--
codes:
mode bmc
depth 15
vcd_sim on
--
proxy_p2:
mode bmc
depth 16
vcd_sim on
--
epoch:
mode prove
depth 7
--
reach:
mode cover
depth 20
vcd off
--
reach_proxy:
mode cover
depth 18
vcd off
--
timeout 3600

[engines]
forward: smtbmc bitwuzla
forward_deep: smtbmc bitwuzla
forward7: smtbmc bitwuzla
forward_proxy: smtbmc bitwuzla
keep: smtbmc bitwuzla
seq: smtbmc bitwuzla
seq7: smtbmc bitwuzla
seq_proxy: smtbmc bitwuzla
codes: smtbmc bitwuzla
proxy_p2: smtbmc bitwuzla
epoch: smtbmc bitwuzla
reach: smtbmc bitwuzla
reach_proxy: smtbmc bitwuzla

[script]
# Read as one unit, since the unit checker's binding uses the shared macros
# without including their file.
# Build the forwarding and keeping proofs with one table, and the epoch proof
# at the full four. The runs to an operation 7 cycles behind the first keep
# some cycles between them free of operations, cycles 6 to 8 for forward7 and
# 5 to 8 for seq7, because full runs to those depths do not finish within the
# time limit. forward_deep adds one step to forward, which costs more than the
# rest of the run. keep stays at depth 18, the least that lets a query 3
# cycles behind an insert in cycle 3 give its result. forward_proxy checks the
# same operations as forward.
forward: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1
forward_deep: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1
forward7: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1 -G IDLE_FIRST=6 -G IDLE_COUNT=3
keep: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1
seq: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1
seq7: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1 -G IDLE_FIRST=5 -G IDLE_COUNT=4
reach: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1
forward_proxy: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1 -G PROXY=1 -G LAST_ACTION=4 -G SKIP_P2_NEXT=1
seq_proxy: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1 -G PROXY=1 -G LAST_ACTION=4 -G SKIP_P2_NEXT=1
proxy_p2: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1 -G PROXY=1 -G LAST_ACTION=4
codes: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1 -G PROXY=1 -G LAST_ACTION=7 -G SKIP_P2_NEXT=1
reach_proxy: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal -G TABLES=1 -G PROXY=1 -G LAST_ACTION=4 -G SKIP_P2_NEXT=1
epoch: read_slang --single-unit -f rtl/ard_flow.f rtl/sva/ard_ftab_chk.sv rtl/sva/ard_ftab_bind.sv sva/ard_ftab_keep_chk.sv sva/ard_ftab_seq_chk.sv ftab_formal.sv --top ftab_formal
# Keep the unit checker's forwarding, window and write-port properties, whose
# table shadow is costly, for the shorter run, and its uniqueness property
# with the entry keeping check for the longer one. Its latency and time-step
# checks are left to simulation.
forward: select -set kept t:$check n:*u_ard_ftab_chk.a_view_current n:*u_ard_ftab_chk.a_flags_current n:*u_ard_ftab_chk.a_checks_current n:*u_ard_ftab_chk.a_own_values n:*u_ard_ftab_chk.a_one_writer %u %u %u %u %i
forward_deep: select -set kept t:$check n:*u_ard_ftab_chk.a_view_current n:*u_ard_ftab_chk.a_flags_current n:*u_ard_ftab_chk.a_checks_current n:*u_ard_ftab_chk.a_own_values n:*u_ard_ftab_chk.a_one_writer %u %u %u %u %i
forward: select -assert-count 5 @kept
forward_deep: select -assert-count 5 @kept
forward: chformal -remove t:$check n:*u_keep_chk.* n:*u_seq_chk.* %u %i
forward_deep: chformal -remove t:$check n:*u_keep_chk.* n:*u_seq_chk.* %u %i
forward7: select -set kept t:$check n:*u_ard_ftab_chk.a_view_current n:*u_ard_ftab_chk.a_flags_current n:*u_ard_ftab_chk.a_checks_current n:*u_ard_ftab_chk.a_own_values n:*u_ard_ftab_chk.a_one_writer %u %u %u %u %i
forward7: select -assert-count 5 @kept
forward7: chformal -remove t:$check n:*u_keep_chk.* n:*u_seq_chk.* %u %i
forward_proxy: select -set kept t:$check n:*u_ard_ftab_chk.a_view_current n:*u_ard_ftab_chk.a_flags_current n:*u_ard_ftab_chk.a_checks_current n:*u_ard_ftab_chk.a_own_values n:*u_ard_ftab_chk.a_one_writer %u %u %u %u %i
forward_proxy: select -assert-count 5 @kept
forward_proxy: chformal -remove t:$check n:*u_keep_chk.* n:*u_seq_chk.* %u %i
keep: select -set kept t:$check n:*u_ard_ftab_chk.a_key_unique %i
keep: select -assert-count 1 @kept
keep: chformal -remove t:$check n:*u_seq_chk.* %i
# Check the results against the sequential reference alone. The first
# operation enters in cycle 3, results leave 10 cycles after their operation
# and a clocked assertion is checked one step later, so depth 17 compares
# the results of the operations entering in cycles 3 to 5.
seq: select -set kept t:$check n:*u_seq_chk.* %i
seq: select -assert-count 3 @kept
seq: chformal -remove t:$check n:*u_keep_chk.* %i
seq7: select -set kept t:$check n:*u_seq_chk.* %i
seq7: select -assert-count 3 @kept
seq7: chformal -remove t:$check n:*u_keep_chk.* %i
# The proxy run adds the descriptor and proxy statistics checks of the
# reference. Its depth compares the operations entering in cycles 3 to 7, so a
# P2, a P8 in the next round of port slots and a translated packet behind it.
seq_proxy: select -set kept t:$check n:*u_seq_chk.* %i
seq_proxy: select -assert-count 5 @kept
seq_proxy: chformal -remove t:$check n:*u_keep_chk.* %i
# Offer a server's SYN+ACK right behind the cookie ACK that creates its entry
proxy_p2: select -set kept t:$check n:*u_seq_chk.* %i
proxy_p2: select -assert-count 5 @kept
proxy_p2: chformal -remove t:$check n:*u_keep_chk.* %i
# Offer the unassigned action codes 5 to 7 as well, which must act as DENY
codes: select -set kept t:$check n:*u_seq_chk.* %i
codes: select -assert-count 5 @kept
codes: chformal -remove t:$check n:*u_keep_chk.* %i
# Reach a late result of the harness, with no assertion left
reach: chformal -remove t:$check n:*u_keep_chk.* n:*u_seq_chk.* %u %i
reach: select -set kept t:$check n:c_late_hit %i
reach: select -assert-count 1 @kept
reach_proxy: chformal -remove t:$check n:*u_keep_chk.* n:*u_seq_chk.* n:c_late_hit %u %u %i
reach_proxy: select -set kept t:$check n:*c_proxy_* %i
reach_proxy: select -assert-count 3 @kept
# Prove the epoch property alone, flattened so that only its cone is left
epoch: select -set kept t:$check n:*u_ard_ftab_chk.a_own_epoch %i
epoch: select -assert-count 1 @kept
epoch: chformal -remove t:$check n:*u_keep_chk.* n:*u_seq_chk.* %u %i
chformal -remove t:$check n:*u_ard_ftab_chk.* %i @kept %d
prep -top ftab_formal
epoch: flatten
memory_map
opt -fast
setundef -undriven -anyseq

[files]
rtl ../rtl
sva sva
ftab_formal.sv
