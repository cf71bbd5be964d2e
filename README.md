# Ardabil-SPC

Ardabil-SPC is a stateful packet classifier for a pair of 100GbE
directions. It classifies every packet against 4,096 prioritized
five-tuple rules for IPv4 and IPv6 and a 256-rule overlay, tracks up to
32K TCP, UDP and ICMP connections, answers the SYNs of protected
servers with SYN cookies, and forwards or drops each packet exactly
L = 96 cycles after it entered. It is written in Verilog-2005 with bound
SystemVerilog checkers for one 450 MHz clock (`aclk`) with a synchronous
active-low reset (`aresetn`). The behaviour at the ports and registers is
specified in [doc/interface.rst](doc/interface.rst), and software uses
the register header [include/ard_regs.h](include/ard_regs.h).

Every unit meets 450 MHz alone in synthesis, and so does the whole
design at full size. The layout at reduced size meets every check
at both corners, with every path from `aresetn` timed and the ports
loaded and driven. Its routed netlist is proved equal to its RTL unit
by unit except `u_verdict`, whose proof gives no answer within its
budget, so `make pnr` fails and this revision is not a release
(`VERSION` reads 1.1-dev). Release 1.0, without the SYN proxy, is the
commit that set `VERSION` to 1.0.
[doc/known_issues.rst](doc/known_issues.rst) lists these and every other
open item.

## Block diagram

```
                              +--> ard_label --> ard_rfc --+
 s_axis0 --> ard_parse --+    |                            |
                         +--> ard_slot --> ard_ovl --------+--> ard_ftab --> ard_verdict --> m_axis0
 s_axis1 --> ard_parse --+    |                            |    ard_state    ard_resp x2 \--> m_axis1
                              +--> ard_hash ---------------+    ard_age           |
                              |                            |                      +------> m_axis_log
                              +--> ard_cookie -------------+
 s_axis0, s_axis1 beats --------------------------------------> delay lines in ard_verdict

 s_axil  --> ard_ctl (registers, table windows, commands) --> irq
```

Each port's beats enter a delay line in `ard_verdict` while `ard_parse`
builds the packet's key. `ard_slot` gives each port one slot in three
and keeps the third for maintenance. The key then goes through the
address labels (`ard_label`), Recursive Flow Classification (`ard_rfc`)
and the overlay (`ard_ovl`), and in parallel through `ard_hash` to the
flow table (`ard_ftab`), where `ard_state` updates the connection and
`ard_age` expires idle entries. `ard_cookie` computes the SYN cookie of
every operation beside them. `ard_verdict` forwards or drops the packet
as it leaves its delay line, rewrites the numbers of proxied
connections, and merges the frames that its two `ard_resp` builders
make into the gaps of each output. `ard_ctl` serves the AXI4-Lite
control port.

## Features

- Two 512-bit AXI4-Stream ports with one constant latency of L = 96
  cycles for every forwarded beat, whole-packet drops, and outputs gated
  until L cycles after reset.
- A parser per port for Ethernet with up to two VLAN tags, IPv4 with
  options and fragments, IPv6 with up to four extension headers in the
  first 192 bytes, TCP with its window-scale and MSS options, UDP, ICMP
  and ICMPv6, with an exception class for every malformed, truncated or
  late header and for a MAC error known by cycle 15.
- A slot rotation (port 0, port 1, maintenance) with an 8-deep key FIFO
  per port, overrun drops and per-operation stamps of bank epoch,
  microsecond time and flush mark.
- Recursive Flow Classification over 4,096 rules, with a four-level 9-way
  label search per address field for 2,048 IPv4 and IPv6 prefixes, the
  direct phase-0 tables and cross-product phases 1 to 3, all
  double-banked and switched by epoch.
- A 256-rule overlay with per-field prefix and range compares and a
  pipelined (priority, slot) minimum, live from the next slot.
- A 32K-entry flow table of four 1K-bucket by 8-way tables with CRC-32 and
  CRC-32C bucket hashes, pending-write forwarding, placement into the
  emptiest candidate, TCP tracking with window checks, UDP and ICMP
  pseudo-states, per-state timeouts, a scanner, flush marks and policy
  generations.
- A SYN proxy under the PROXY rule action, with SipHash-2-4 cookies and two
  key slots, the generated SYN+ACK, SYN, ACK, window update and RST frames
  merged into free output cycles under a link meter, and sequence
  translation of every packet of a proxied connection, with no change to
  any forwarded packet's latency.
- Per-rule 64-bit packet and byte counters, a log stream of dropped
  packets' headers, statistics and interrupts.
- AXI4-Lite control with table windows and fills, overlay staging, an
  ordered command queue with completions, and commits that refuse table
  writes while pending.

## Measured results

Each figure comes from the make target in the first column, run at
seed 1. Targets marked "outside CI" are run by hand. The 64-byte frames
of the tests are 60 bytes on the ports, which carry no frame check
sequence.

| Target (make) | Requirement | Result |
|---|---|---|
| `test-tb_rate` | every forwarded first beat exactly L after entry, no loss but policy drops, both ports at 148.8 Mpps of 64-byte frames and with mixed sizes, with host commands running | met: 8,500 frames per port at 148.80 Mpps, then 6,000 per port with 54 host commands, IMIX and random sizes, every output beat at entry + 96 and no overrun |
| `tb-rate-full` (outside CI) | same, at least 50,000 packets per port | met: 52,000 frames per port with 704 host commands, 34,666 of them at 148.81 Mpps, every beat at entry + 96 and every verdict equal to the model's |
| `test-tb_bigframe` | latency and exact counts for frames over 16 MiB | met: frames of 2^24 + 1 to 2^24 + 63 bytes and of 65,534 to 65,536 bytes amid 380 ordinary frames, every beat at entry + 96 and byte counters equal to the model's |
| `test-tb_byte_count` | per-rule packet and byte counts, log lengths and link meter for every last-beat size on both ports | met: 1,448 frames of 60 to 65,599 bytes, every last-beat size from 1 to 64 on both ports, to 194 overlay rules, every counter equal to the model's and to the lengths sent, every dropped frame's log record equal to the model's, and each output's cookie held while LINK_SLACK equals the meter and started once it is one byte higher, for every size |
| `test-tb_reset`, `test-tb_reset_state`, `test-tb_reset_short1` to `3`, `test-tb_proxy_reset` | a reset alone, in mid-traffic and with control work pending, from random initial state with assertions on, and an access in the first cycle after it | met: every register and counter back to its reset value, no stale completion, log record or generated frame (resets of 1, 2, 3 and 8 cycles with cookies queued and leaving), transfers accepted in the first cycle after each reset, and no assertion firing after power-up and mid-traffic resets of 1, 2 and 3 cycles from random flop state in the two-state simulator |
| `test-tb_smoke_4state`, `test-tb_reset_edge1_4state`, `test-tb_reset_short2_4state`, `test-tb_reset_short3_4state` | the smoke and short reset tests in the four-state simulator with the checkers bound | met: the testbench's checks pass and no assertion fires after the usual reset of 8 cycles, after power-up resets of 1, 2 and 3 edges and after resets of 1 to 3 cycles in mid-traffic |
| `test-tb_commit`, `test-tb_overlay` | every packet classified under one epoch, overlay live from the next slot | met: 3 commits and 24 overlay writes under line-rate traffic |
| `test-review_idle` | idle entry removed no earlier than its timeout, no later than 60 us after | met: found at age 1,000 us and gone at 1,001 us with a timeout of 1,000 us |
| `test-tb_ageing` | same, packet and host entries | met: removed 2.2 to 3.6 us after expiry |
| `test-ftab_wrap` | same, across the 32-bit time wrap | met in the flow-table unit: entries of 1,000 and 3,000 us hit at their timeout and miss 1 us later, at the wrap and after it |
| `model-placement` | fewer than 1 in 1,000 inserts fall back at 85 % occupancy, random keys | met in the model: 1.76 in 10,000 over 1,000,000 churn inserts (two tables of 4K buckets by 4 ways give 3,069 in 10,000) |
| `tb-churn` (outside CI) | same, on the RTL | met: 1.10 in 10,000 (11 of 100,000 inserts), the model's count |
| `test-tb_capacity` | 4,096 RFC rules | met: 4,096 rules loaded, 1,193 distinct rules hit by 1,200 packets, every verdict equal to the linear first-match search |
| `test-label` | 2,048 prefixes per address field, IPv4 and IPv6 mixed | met in all six prefix-set modes |
| `test-tb_proxy` | SYN proxy exchange for IPv4 and IPv6 with 0 to 2 VLAN tags, every generated frame checked byte by byte, translation across the 2^32 wrap | met: 12 connections, every generated frame equal to the model's and to the test's own prediction |
| `test-tb_proxy_cookie`, `test-tb_proxy_setup`, `test-tb_proxy_modes` | bad cookies, key rotations, resends, server RST, timeouts, flush, host insert, commits and revalidation, reset in mid-handshake | met |
| `test-tb_proxy_load` | latency and no loss under a SYN flood at 148.8 Mpps, link meter respected | met: 27,056 SYNs on port 0 at 148.81 Mpps against 6,000 frames on port 1 with 771 host commands, every forwarded beat at entry + 96. 26 cookies were sent, because line-rate traffic on port 1 leaves them little link time |
| `tb-proxy-load-full` (outside CI) | same, at least 50,000 packets per port | met: 222,668 SYNs and 50,000 frames with 6,557 host commands, every forwarded beat at entry + 96 |
| `test-tb_proxy_mix` | proxied and ordinary connections at random on both ports, every frame equal to the model's | met: 57,866 frames, 515 proxied and 513 direct connections and 5,043 generated frames |
| `test-tb_proxy_mix_race` | a cookie ACK and the server's SYN+ACK in the next slot | met: the window update carries the cookie + 1 |
| `tb-proxy-mix-full` (outside CI) | same as `test-tb_proxy_mix`, 1,000 clients over 4,000,000 cycles | met: 743,163 frames, 7,696 proxied and 10,092 direct connections, every frame, verdict and statistic equal to the model's |
| `synth` (outside CI) | 450 MHz at full size (ASAP7 slow corner, 2,222 ps) | met: worst setup slack +70.5 ps in the flow table's update loop, no failing endpoint, 1,770,794 cells and 3,640 RAM macros in 2.65 mm2, with the ports loaded and driven |
| `syn-ftab` (outside CI) | flow table alone at 450 MHz | met: +91.9 ps, no failing endpoint, 567,738 cells, against the top's clock terms |
| `syn-parse`, `syn-label`, `syn-cookie`, `syn-verdict`, `syn-resp` (outside CI) | each unit alone at 450 MHz | met: +303.8, +414.5, +655.4, +185.2 and +584.6 ps, no failing endpoint |
| `pnr` (outside CI) | every net routed, no DRC violation, no negative setup or hold slack at WC and BC, every port with minimum and maximum delays | layout met, target not met because `pnr-equiv` below fails: every net routed, 0 router DRC violations, worst setup +71.4 ps and hold +7.0 ps at WC, +456.7 ps and +11.4 ps at BC. Every path from `aresetn` is timed (worst setup +101.8 ps and hold +36.6 ps at WC, +456.7 ps and +141.6 ps at BC), every output carries 5 fF and every input a BUFx2 driver. 1,084,411 cells and 342 RAM macros at 43.3 % of a 614,908 um2 core, connection check passed |
| `pnr-equiv` (outside CI) | routed netlist equal to its RTL | not met: 11 of the 12 units and the top with the units as boxes proved equal on this revision, `u_verdict` undecided at its one-hour budget with the byte counts of its two ports open |
| `pnr-equiv-synth` (outside CI) | synthesized netlist equal to its RTL | not met: with `PNR_EQ_ONLY=u_verdict` on this revision, `u_verdict` undecided at 3,585 s of its hour (3.9 GB) with 4 compare points of the byte counts open. Its other jobs were not run on this revision |
| `pnr-sim-smoke`, `pnr-sim-reset` (outside CI) | netlist passes a top-level test and leaves reset from X with every control output known | met on the routed netlist of this revision: the salted smoke test with 0 errors at cycle 2,171, every control output known for 200 cycles after reset |
| `lint`, `elab` | lint clean, no latch, loop, undriven or multiply driven net | met on every unit, on `ard_top` and on the reduced top |
| `coverage` | 90 % of lines and branches, every cover point of the test plan | met: 99.0 % of lines (790 of 798), 99.5 % of branches (1,085 of 1,090), 146 of 146 cover points |
| `formal` | forwarding, key uniqueness, sequential results, no loss, order and latency, epoch, generated frames and translation | 13 proofs and 2 cover runs: delay line, verdict ring, label and RFC epoch, flow-table epoch, both FIFOs, output merge (`vmerge`) and translation (`vxlate`) unbounded, and on a 2-bucket, 2-way flow table forwarding bounded at depth 14, uniqueness at 18, the sequential reference at 17, with the SYN proxy at 16 (`ftab_proxy_p2`) and with action codes 5 to 7 at 15 (`ftab_codes`). Every one passed on this revision in a CI run on a clean clone, the longest `ftab_keep` in 695 s on a loaded machine |
| `formal-deep` (outside CI) | the same at greater depth | met on this revision: `ftab_forward_deep` (depth 15) in 353 s, `ftab_forward7` (17) in 190 s, `ftab_seq7` (20) in 180 s, `ftab_seq_proxy` (19) in 630 s, `ftab_forward_proxy` (14) in 359 s, and the covers of `ftab_reach_proxy` reached by step 17 |
| `.ci/run` | CI in about half an hour (under 35 minutes on a clean clone on an idle 8-core machine) | not shown: a run of a clean clone of this revision with an empty HOME passed in 41 minutes 57 s (89 tests, 15 proofs, 46 mutant rows) on a machine that also ran a synthesis and equivalence job by hand for part of the run |
| `mutants` | every row killed, at most two waived | 46 rows: 45 killed by the tests they name and 1 waived (m17), every row on this revision |

The reduced sizes of `make pnr` are a flow table of 32 buckets by 2
ways, label levels 3 and 4 of 16 nodes, RFC tables of 16 entries, 16
overlay rules and 64 rule counters (`REDUCED_PARAMS` in the Makefile).
At these sizes the table window refuses entries past each smaller
table, OVL_CMD refuses slots at or above the overlay rule count, and the
counter commands refuse rule ids at or above the counter count. Each
table index that classification forms and each 10-bit bucket field
keeps its low bits, and only rule ids below the counter count are
counted. Synthesis and layout keep the twelve unit instances as modules, so that
the routed netlist can be proved equal to its RTL unit by unit. The
reduced top still holds about 818,000 cells in synthesis, because the
widths of the parsers, the hash, the cookie unit, the flow-table
pipeline and the label lines do not depend on the table sizes.

## Build and test

You need Verilator 5.052, slang, Verible, SymbiYosys with Yosys, Yices
and Bitwuzla, GNU make, Python 3 with scapy, and the synthesis and
simulation tools listed in [tools/README.rst](tools/README.rst). Run the
checks of CI with:

```
make COVERAGE=1 lint elab test coverage formal mutants
```

`make lint` lints every shipped build, and `make elab` reads it as
synthesis does and refuses latches, combinational loops and undriven or
multiply driven nets. `make test` runs every self-checking test and
prints a summary. With `COVERAGE=1` the tests are built with line and
user coverage, and `make coverage` merges their data and checks it
against the test plan, so the tests run once. Without `COVERAGE=1`,
`make coverage` runs the tests again with coverage builds. `make formal`
runs the proofs of [doc/formal.rst](doc/formal.rst), and `make mutants`
runs the mutation table of [doc/mutants.rst](doc/mutants.rst) with plain
builds.

`.ci/run` installs what the checks need and runs the same checks in two
steps. `make COVERAGE=1 BUILD_JOBS=N ci-prepare` first builds the
top-level testbench, the reference model and the test inputs with all N
cores, and runs `make lint` and `make elab` beside them. `make
COVERAGE=1 BUILD_JOBS=1 ci-first test coverage formal mutants` then builds each simulator with one job, so that every
job takes one core, and starts the jobs of `CI_FIRST` ahead of the rest,
longest first. Where ccache is installed, the simulator builds go through
it (`OBJCACHE`), so that the simulator runtime, which every build
compiles, is compiled once for each set of flags.

Outputs go to `build/`, and `SEED=N` selects the random seed of the tests
(1 by default). `make help` lists the other targets.

To add a build or a test, edit the Makefile:

| Variable or macro | Use |
|---|---|
| `LINT_TOPS` | `top:file-list` pairs that `make lint` checks |
| `ELAB_TOPS` | `top:file-list` pairs that `make elab` checks |
| `verilator_test` | `$(eval $(call verilator_test,NAME,TOP,FILE_LIST,C_SOURCES,EXTRA_FLAGS,PLUSARGS))` defines `test-NAME` |
| `python_test` | `$(eval $(call python_test,NAME,SCRIPT,ARGS))` defines `test-NAME` |
| `TESTS` | names of the tests that `make test` runs |
| `KNOWN_FAIL` | tests whose failure is reported but does not fail `make test`, each with an entry in `doc/known_issues.rst` |
| `CI_FIRST` | jobs of CI that run for minutes, longest first, which CI starts ahead of the rest |

File lists give paths from the top of the repository. Lint waivers go in
`rtl/lint_waivers.vlt` (Verilator) and `rtl/lint_waivers_slang.f`
(slang), each with its reason.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers and behaviour seen from outside |
| `doc/architecture.rst` | Units, pipeline and budgets |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/ram_mapping.rst` | RAM wrappers, FIFO and macro mapping |
| `doc/test_plan.rst` | Features and review rows, their tests and cover points |
| `doc/formal.rst` | Formal proofs, their harnesses and depths |
| `doc/mutants.rst` | Mutation flow and its table of deliberate test bugs |
| `doc/known_issues.rst` | Known failures, missed targets and weaknesses |

## Tools

[tools/README.rst](tools/README.rst) lists the tool versions and which
tool runs each step.
