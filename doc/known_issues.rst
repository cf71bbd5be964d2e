Known issues
============

This list holds every test that is known to fail, every missed target,
every feature not yet built and every weakness found by a test, a probe
or a reading of the design. A test named under failing tests is run by
``make test`` and reported, but its failure does not fail the target.
Each such entry starts with the test name, as it stands in
``KNOWN_FAIL`` in the Makefile, and gives the reason.

Failing tests
-------------

No test is known to fail. ``make tb-proxy-mix-full`` (outside ``make
test``) found the case of a server's SYN+ACK one slot behind a P2 at
seed 1 before the adjacent-slot fixes, and it passes at seed 1 since.

Bounded flow-table proofs
-------------------------

Every flow-table proof except ``ftab_epoch`` is bounded and runs on one
table of 2 buckets by 2 ways. The first operation enters in cycle 3,
reaches the update stage 5 cycles later and leaves with its result 10
cycles after it entered, and a clocked assertion is checked one step
later. Depth D therefore checks the update stage for the operations
entering in cycles 3 to D - 7 and compares the results of those entering
in cycles 3 to D - 12.

``ftab_forward`` runs at depth 14 in CI (operations 1 to 4 cycles apart),
one step less than ``ftab_forward_deep`` (depth 15) of ``make
formal-deep``. Before the last change of the check stage, which acts only
on a proxied entry, ``ftab_forward`` passed in 1,768 s (524 s of processor
time) on the shared machine at a load of 30 to 45 on 8 cores, and
``ftab_forward_deep`` stopped at its 40-minute limit after steps 0 to 13
had passed in 1,851 s, so its last step alone costs more than the rest of
the run.

``ftab_keep`` (depth 18), run beside ``ftab_forward_deep``, did not finish
within its 40-minute limit either, after steps 0 to 16 had passed in
1,610 s, so on a machine that loaded it fails CI. A smaller depth is no
shorter form of it, because depth 18 is the least at which a query 3
cycles behind an insert in cycle 3 gives a result that its keeping check
compares. A split of its two properties into runs side by side has not
been tried, and its time on an idle machine has not been measured.

Operations 6 and 7 cycles apart are checked by ``ftab_forward7`` (depth
17) and ``ftab_seq7`` (depth 20) only with some cycles between them kept
free of operations (cycles 6 to 8 and 5 to 8), because full runs to those
depths do not finish within the time limit. An operation 7 cycles behind
another is the first to read the bucket back from the RAM. Both run in
``make formal-deep``, and neither was run on this revision.

The harness narrows TCP numbers and timeouts to 4 bits, so sequence wrap
is left to simulation, and the choice of the emptiest candidate across
tables is left to the unit testbench. The reference does not check the
forward bit of a no-policy or collision verdict, because the unit reads
those settings in its update stage. The 4-bit numbers leave out more with
the proxy. The cookie of an ACK is then 0 to 14 or 0xFFFFFFFF, so the
proxy runs see only two kinds of cookie: MSS class 0 with key slot 0, step
0 and a window scale of 0 to 14, and MSS class 3 with key slot 1, step 3
and no window scale. SEQ - DELTA and ACK + DELTA wrap only through DELTA,
and the time moves too little for PROXY_SYN_SENT to expire or for P5 to
resend unless PX_RESEND or the timeout register is small. A flow's side
is not tied to its port.

``ftab_seq_proxy`` (depth 19) compares the operations entering in cycles
3 to 7 with the SYN proxy, which takes in a P2, a P8 in the next round of
port slots and a translated packet behind it. Its last step is the
costliest, and the run is in ``make formal-deep`` with its cover run
``ftab_reach_proxy``. On this revision ``ftab_seq_proxy`` stopped at its
40-minute limit at a load of 35 to 50, after steps 0 to 15 had passed in
2,305 s, so it compared the operations entering in cycles 3 and 4 only,
and ``ftab_reach_proxy`` was not run. Its harness leaves out a server's SYN+ACK one or two slots behind the cookie
ACK that creates its entry. ``ftab_proxy_p2`` (depth 16) runs without that
assumption and ``ftab_codes`` (depth 15) offers the unassigned action
codes 5 to 7 as well, both in CI. The case of a P2, a host insert that
keeps the entry and two later operations of the key is not compared with
the reference, because their results leave beyond the depth.

Every flow-table harness assumes that two packet operations of one port
enter at least three cycles apart, which the unit requires of its input
(``a_port_spacing`` in its bound checker). The harness issues packets only
in their port slots of the rotation, which already keeps that spacing, so
the assumption removes no case from the runs.

``ftab_forward_proxy`` (``make formal-deep``) runs the forwarding
properties of ``ftab_forward`` with the proxy harness of
``ftab_seq_proxy``. At depth 14 it found a fault of the check stage:
after a P2, an RST with an invalid cookie that removed the entry, a
host insert of the key and a server's SYN+ACK in cycles 3 to 6, a second
SYN+ACK in cycle 7 reached the update stage with window check 6 wrong
(``a_checks_current``), because the check stage took the removed entry's
DELTA. The check stage was changed since, and the flow-table testbench
replays that order (``make test-ftab-quick``). On this revision the
depth-14 run stopped at its 40-minute limit at
a load of 35 to 50, after steps 0 to 12 had passed in 1,506 s. The task
therefore stops at depth 13, whose checks are exactly those steps, and
the order of the fixed fault is left to the unit testbench. The depth-13
task was not run on its own.

SYN proxy
---------

The proxy rows are tested by the directed exchange of the flow-table
smoke test (``make test-ftab_smoke_full`` and
``test-ftab_smoke_small``) and by the random traffic of the flow-table
unit testbench (``test-ftab-unit``, ``test-ftab-quick`` and
``test-ftab_wrap``). About 30 % of that traffic belongs to 16 proxied
flows, eight of them in the buckets of 48 other TCP flows, whose rules
are mostly PROXY from the client and any action from the server and
change with every commit. The clients send lone SYNs with MSS and
window-scale options, valid cookie ACKs (some of the time step before),
damaged, stale and early cookies, retransmitted cookie ACKs with
PX_RESEND at 1 us, data and RSTs, and the servers send SYN+ACKs with
right and wrong acknowledgments, data, FINs and RSTs. Host commands,
commits with and without revalidation and a new cookie key every 3,000
to 9,000 cycles run beside them. The reference is the model, which also
gives each slot the cookie result of the cookie unit, and the testbench
compares every verdict word with its MARK and translation fields, every
response descriptor, every host result and the proxy statistics.

The sequences ``random`` and ``short`` print how often each proxy row
was reached and fail when one of P1 to P12 (P5 with and without a
resend, P12 from either side) or the RST of row 9 never is. Seeds 1 to
12 of ``short`` and ``reset`` and seeds 1 to 7 of ``random`` pass. In
these sequences a client sends on its own port and its server on the
other, the server's SYN+ACK comes at least 24 cycles after the client's
latest cookie ACK, and a proxied flow stays quiet for 15 cycles after a
host command on it. ``test-ftab_proxy_free`` drops those limits, so that
a server's SYN+ACK can follow the client's cookie ACK in the next cycle.
It found the P2 and P8 case of the proofs above, and it passes since that
fix (seeds 3, 4, 9, 11 and 12 were run).

The flow-table proofs of ``make formal`` were run with the proxy,
before the flow table's timing changes and the P11 fix, and all passed
at their former depths (``ftab_forward`` at 15 in 1,632 s, ``ftab_keep`` at 18 in
1,240 s, ``ftab_seq`` at 17 in 596 s, ``ftab_epoch`` unbounded and the
cover run reached, on a loaded machine). Their harness builds the unit
without the cookie delay, applies no key and keeps to the four stateful
actions, so they say nothing of the proxy rows, and because results now
leave ten cycles after an operation enters instead of eight, the same
depths reach fewer operations than before. The proxy rows are compared with
a reference by ``ftab_seq_proxy`` (see Bounded flow-table proofs).

The results of ``make pnr`` with the proxy are given in the sections on
the layout and the equivalence at reduced size below.

Under the SYN flood of ``tb_proxy_load`` almost every cookie is dropped
at the full queue of ``m_axis1``, as the specification requires. Port 1
sends its frames back to back at line rate in both phases of the test,
so its forwarded frames hold the whole link of ``m_axis1``, and the link
meter does not drain once the cookies have filled it to LINK_SLACK. The
first 18 cookies fill the slack of 1,536 bytes. The reset value of
LINK_RATE (0x1BC7) drains 0.0016 % more slowly than 100 Gb/s, so under
full traffic the meter creeps up by about one byte in 2,300 cycles. The
proxy can therefore answer a flood only with the spare time of the
reverse link. For each phase of port 1, the table gives the SYNs that
entered while it ran and the cookies that left in the same span shifted
by L, at seed 1.

.. list-table::
   :header-rows: 1

   * - Make target
     - Traffic on port 1
     - SYNs on port 0
     - Cookies sent
   * - ``test-tb_proxy_load``
     - 60-byte frames at 148.8 Mpps
     - 3,000
     - 18 (0.60 %)
   * -
     - Mixed sizes at line rate
     - 24,049
     - 0
   * - ``tb-proxy-load-full``
     - 60-byte frames at 148.8 Mpps
     - 25,000
     - 18 (0.07 %)
   * -
     - Mixed sizes at line rate
     - 197,656
     - 0

In both runs the 8 cookies left in the queue went out after port 1
stopped. A phase with spare time on the reverse link, in which cookies
would leave in numbers, is not part of the test.

Three packets of one flow in adjacent cycles (a P2, the server's SYN+ACK
and a client's packet) lie outside what the flow table accepts, because
two packet operations of one port must enter at least three cycles
apart. The bound checker asserts that spacing (``a_port_spacing``), and
every testbench of the flow table keeps to it. A P2 and a P8 in adjacent
cycles, or with one cycle between them, are handled as a sequential
table would, and the smoke test covers both.

Mutant m17
----------

The equivalence proof of mutant row m17 (``make mutants-prove``) fails
since the label boundaries are compared in 32-bit chunks as the node
leaves its RAM. The fault (the reset value of a level's bank bit, which
is read only with its valid bit) is unchanged, but eqy leaves 3 of 128
partitions of the RAM word (``node_next`` of levels 2 to 4) unproved,
and two reworked configurations did not finish within 11 and 21
minutes. The row is waived with that reason, the only waiver of the
table.

Missed targets
--------------

``make synth`` with the SYN proxy met 450 MHz only on its fifth run, on
the revision before the flow table's timing was closed, with +56.1 ps
and no failing endpoint (1,758,700 cells, 2.65 mm2, 3,640 RAM macros).
Every run was built 100 ps inside the clock
and reported against the SDC. The margin is thin and moves by up to
about 100 ps with changes elsewhere, as the last two runs show: they
differ only by the action-code fix in the flow table's context stage
and by moving two adder functions into a shared header, and the worst
path moved from the update loop of the flow table at -24.1 ps to the
cookie unit at +56.1 ps.

.. list-table::
   :header-rows: 1

   * - Revision
     - Worst setup slack
     - Total negative slack
     - Failing endpoints
     - Worst path
   * - Proxy added
     - -114.1 ps
     - -149.3 ps
     - 2
     - ``translated_u`` into ``maxend_grows_x1_u`` (flow table)
   * - Flow table's window checks reworked
     - -93.4 ps
     - -265.8 ps
     - 6
     - bucket RAM row select into ``age_ahead_f2`` (flow table), and one
       64-bit add of a cookie half round (-10.9 ps)
   * - Adjacent-slot fixes, flow-table, cookie and merge timing changes
     - -55.8 ps
     - -59.9 ps
     - 2
     - the link meter loop of an output (``meter_reg`` into itself)
   * - The meter's low-half add as a prefix network
     - -24.1 ps
     - -121.9 ps
     - 7
     - ``merge_way_reg`` into ``wb_entry`` (flow table's update loop)
   * - Action-code fix and the shared adder header
     - +56.1 ps
     - 0
     - 0
     - one half round of the cookie unit; the flow table at +118.2 ps and
       the link meter at +139.1 ps

The cookie unit alone (``make syn-cookie``) meets by 231.0 ps and the
output merge alone (``make syn-verdict``) by 325.6 ps, so the whole
design runs these units far closer to the clock than their own runs.

``make syn-ftab``, which synthesizes the flow table alone with the same
options at 2,220 ps, meets the clock with +89.9 ps and no failing
endpoint (561,853 cells). Its worst path runs from the context of the
update stage into the liveness bits of the write-back registers
(``wb_live_at``). ``make synth`` has not been run on this revision.

The parser and the label search meet the clock alone (``make
syn-parse``, +222.5 ps, and ``make syn-label``, +358.1 ps).

The collision target (fewer than 1 in 1,000 inserts falling back at 85 %
occupancy) is met in the model at full scale (``make model-placement``)
and on the RTL by ``make tb-churn`` (100,000 inserts at 85 %), which runs
outside ``make test`` because it takes about 460,000 cycles.

Layout at reduced size
----------------------

``make pnr`` lays out ``ard_top`` with the reduced table sizes of
``REDUCED_PARAMS`` in the Makefile. With the SYN proxy its netlist holds
793,840 cells, of which 236,524 are registers, and 342 RAM macros, far
above the 40,000 cells aimed at for the reduced build. Most registers
sit in the parsers, the hash, the cookie unit, the flow-table pipeline
and the label lines, whose widths do not depend on the table sizes, so
no choice of sizes brings the whole top below that figure. The whole top
is laid out rather than each unit alone, because the hold misses of the
earlier layouts were at the ports of the top. Synthesis and layout keep
the twelve unit instances as modules with the ports of their text, so
that the routed netlist can be proved equal to its RTL unit by unit.

One attempt of ``make pnr`` ran with the SYN proxy, on the revision
before the flow table's adjacent-slot and action-code fixes and the
timing changes of the flow table, the cookie unit and the output merge
(called the layout's revision below), and it has not been repeated on
this one. It closes timing and
routing, and it fails ``make pnr-report`` on 23 nets with no driver in
the routed netlist, so the layout target is still missed. The figures
below are from ``make pnr-report`` on that attempt.

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Worst setup slack (ps)
     - +4.8
     - +533.2
   * - Worst hold slack (ps)
     - +27.0
     - +6.3

The layout has no router DRC violation and no unrouted net, and holds
1,098,459 standard cells and 342 macros, 267,993 um2 of cells in a core
of 611,061 um2 (43.9 % utilization). Its routed netlist has no floating
cell input, no open unit pin and no unknown cell. The stages of the flow
took 110 minutes on three cores of a loaded machine, with a peak of
16.6 GB in detailed routing, and synthesis took another 11 minutes. The
first run of the routing stage was killed by the kernel at 15.7 GB when
the machine ran out of memory, and the stock flow was started again on
the same folder, from the database of global routing and with the same
settings. That killed run (13 minutes) is not counted above.

The 23 nets with no driver all lie in the top, each between ``u_ctl``
and an input bit of ``tbl_wdata`` that ``u_rfc`` does not read at the
reduced sizes (bit 1138 among them). ``u_label`` reads the same bits.
Before placement each of these nets connects ``u_ctl``, ``u_label`` and
``u_rfc``. The timing repairs of placement and of the clock-tree step
gave the driver and the loads of ``u_label`` a new net and left the old
one on the ``u_rfc`` pin, with nothing to drive it. The design still
works, because nothing reads those pins, and ``u_rfc`` alone is proved
equal to its RTL, but the top is not. A second attempt has not been
run, because a layout takes two hours. The remedy expected to close it
is to mark, in the hook of the floorplan step, the nets that reach a
unit input that nothing inside the unit reads, so that no repair takes
such a net apart.

The unit outputs that no unit reads keep their drivers now. The hook of
the floorplan step marks every cell that drives such an output with
``dont_touch`` before the stock flow removes dead logic (370 output bits
in this attempt), and the flow still removes 204 dead cells. In the
layouts before the proxy, the removal cut those drivers and left 702
nets with no driver. The floorplan database of the layout's revision was written
out as a netlist and checked with ``pnr/netlist_check.py`` before the
full run, with no net without a driver and no open unit pin.

The layout synthesis is aimed 100 ps inside the clock, as ``make synth``
is. Its own estimate still misses the clock by 136.5 ps, in the half
rounds of the cookie unit, and the repairs of the clock-tree step close
it. Hold is closed by two settings of ``pnr/config.mk`` and one hook: a
margin of 15 ps in the hold repairs of the clock-tree and global-routing
steps (``HOLD_SLACK_MARGIN``), and a hold repair on the extracted wires
after detailed routing. The routed repair is needed: the extracted wires
showed setup missed by 15.1 ps and hold by 74.1 ps, and the repair added
4,858 hold buffers in its first round. The hold repair of the clock-tree
step started from -306.5 ps at the ``bvalid`` register of the register
interface and added about 101,700 hold buffers. Port delays per corner
were not tried, so the virtual clock of the port delays still takes one
latency for both corners.

Two attempts ran on the revision before the SYN proxy. Both closed
timing and routing, and both failed ``make pnr-report`` on the
connections of the routed netlist (702 nets with no driver in the
second), because the removal of dead logic cut the drivers of unit
outputs that no unit reads. The layouts of release 1.0 ran flat, and
their second attempt missed hold by 5.8 ps (WC) and 9.0 ps (BC), because
no hold repair followed detailed routing. Their first attempt was
stopped in global routing with about 27,600 tracks of overflow at the
die edge where the pin placer had put every stream pin. The pins are
spread over the four sides since then (``pnr/io.tcl``).

``make pnr-report`` checks every connection of the routed netlist: it
fails on a net with no driver, a cell input with no net and a unit pin
with fewer bits connected than it has. A copy of the synthesized netlist
with one ``hash_salt0`` bit of ``u_ctl`` cut from its driver fails it,
and the unchanged netlist passes.

``make pnr-sim-smoke`` runs the smoke test and then a salted phase: both
hash salts are set to all ones and 200 SYNs are sent under an overlay
create rule, with the model built for the reduced flow table. On the
layout's revision it passes on the synthesized and on the routed netlist (0
errors at cycle 2,271), and so does ``make pnr-sim-reset`` (every control
output known for 200 cycles after reset). With one ``hash_salt0`` bit of
``u_hash`` left without a driver in the synthesized netlist of an
earlier revision, the salted phase failed with unknown control outputs
and missing beats.

Equivalence at reduced size
---------------------------

``make pnr-equiv`` proves a netlist equal to its RTL by parts: each of
the twelve unit instances against its own RTL at the reduced sizes that
the top hands it, then the top with every unit as a black box in both
designs. On the routed netlist of the layout's revision it ran in three parts
side by side (``PNR_EQ_ONLY``). Every unit is proved equal to its RTL,
the longest being ``u_verdict`` (612 s, 2.3 GB), ``u_ftab`` (242 s,
1.4 GB), ``u_parse0`` (224 s) and ``u_parse1`` (206 s), and the cookie
unit took 15 s. The checker refused the top at once (exit 3) on one of
the 23 nets with no driver above, so the routed netlist is not proved
equal to its RTL.

``make pnr-equiv-synth`` runs the same jobs on the netlist of synthesis
with the units kept. On the layout's revision they were run on the netlist of
the layout's own synthesis, which is the same netlist, with ``make
pnr-equiv`` and ``PNR_EQ_NETLIST``. Every job passes but ``u_verdict``,
for which the checker found no answer within its 30-minute budget
(exit 2, 2.6 GB). It left ten compare points open, all in
``a_count_reg`` of the two ports, which holds the count of the set bits
of a beat's ``tkeep``. Such a count is a tree of adders that synthesis
builds in its own order, which is hard for the checker without hints.
Given to a trial of this job as hints, the synthesis stages were not
read, because they are written for the whole top and its ports. The
same job passed on the routed netlist, whose repairs
changed that logic. Before the proxy every job passed (17 minutes with
the synthesis).

The whole top is not proved flat, because the equivalence checker gave
no answer on it: with ``aresetn`` held low for two cycles and the
synthesis stages as hints, a run on the flat synthesized netlist used
its 30-minute budget and 5.9 GB, and a run on the flat routed netlist of
release 1.0 its one-hour budget and 7.1 GB (exit 2 both times).

Note that the references of ``ard_label``, ``ard_age``, ``ard_ctl`` and
``ard_verdict`` hold unknown values (a read past the end of the
one-node label RAM of level 1, and unknown constants), where the
checker lets any value of the netlist pass, so a pass says nothing about
those bits.

Weaknesses
----------

Table fills
   A table-window fill writes about one entry every three cycles, so a
   phase-0 port table of 65,536 entries takes about 196,000 cycles. The
   specification allows it, but policy loads dominate the test time.

SYN proxy captures
   The generated frames and translations that the proxy tests expect
   come from the generator's own SipHash-2-4 and frame builder, and the
   dry run (``make test-proxy_dryrun``) matches them with the model's.
   The time step T stays 0 in every test, because a step lasts about 67
   seconds, so the step wrap from 63 to 0 is reached only through
   cookies made for step 63 and stale steps 1 and 2. A reset with
   generated frames still queued is not run, since the runner waits for
   every predicted frame before a reset.

Link meter ceiling
   The link meter register holds the drained level and saturates at
   2^32 - 1, while the specification saturates the meter before the
   drain. After the meter has saturated, which takes about 16 MiB sent
   above LINK_RATE, the register stays up to LINK_RATE higher than the
   specification's meter until both reach zero, so a generated frame can
   start one cycle later than the earliest allowed cycle. No test reaches
   the ceiling.

Random proxy mix
   ``tb_proxy_mix`` applies keys, commits and changes LINK_SLACK only
   with no packet in flight, because the specification lets each of
   them act anywhere within its write, so packets that meet them in
   flight are left to the directed proxy tests. At the seeds run no generated
   frame was dropped (GEN_DROP 0), so the merge's full queue is left to
   ``tb_proxy_load``. The clients take their next step from the model's
   verdicts, so the test finds a difference between the design and the
   model but not a fault that both share.

Byte counts
   The per-packet byte count that feeds the per-rule counters is 32 bits
   wide, so a frame of 4 GiB or more adds its length modulo 2^32, as the
   specification states. ``test-tb_bigframe`` counts frames just over
   16 MiB exactly, but no test sends a frame of 4 GiB or more, which
   would take about 67 million cycles.

Label RAM reads past the end
   The structural check warns that the label node RAMs, whose depths
   (1, 9, 81 and 729) are not powers of two, can be read past their end.
   The design never does so in operation, and a bound checker asserts
   the address range after the first edge.

Small flow-table configurations
   The flow table can be built with one or two tables for the formal
   proofs. Those builds have been run only in a copy of the smoke
   testbench given a ``TABLES`` parameter, with the bound checker on,
   which raised no assertion. The smoke test does not pass there,
   because several of its directed cases expect an insert where the
   smaller table is already full.

Checkers under random start values
   Verilator 5.052 fails an assertion of the form
   ``(a |-> b) and (c |-> d)`` under ``disable iff`` at the first edge
   when the flops start from random values. The checkers avoid that form.

Reference model
   The model cannot predict which log records the log FIFO discards, so
   statistics are compared only after traffic has drained, LOG_DROP is
   compared with the records that never came, and ``tb_overrun`` leaves
   the LOG_OVERFLOW interrupt out of its interrupt compares. The time of
   INIT_DONE and of the first scanner step are settings of the model,
   and tests rely only on bounds for them.

Salt bits held at a constant
   A hash salt bit that a netlist holds at a constant adds a constant to
   the salted sum, which moves every bucket of a table by the same
   amount. Placement, collisions and verdicts stay as they were, so no
   simulation sees it. With ``hash_salt0`` bit 3 of ``u_hash`` tied to 0
   in the synthesized netlist, ``make pnr-sim-smoke`` (salts all ones,
   200 and 400 SYNs) passed, where a change of the collision statistics
   or of a verdict was hoped for. The unit equivalence proofs and the
   connection check of ``make pnr-report`` are what catch such a fault in
   a netlist. A salt bit with no driver is caught by the salted smoke run.

Time wrap
   The microsecond time wraps every 2^32 us (about 71.6 minutes), which
   no test reaches from reset. The flow-table unit testbench starts the
   time shortly before the wrap instead, and ``test-ftab_wrap`` checks
   the flow table, the state machine and the scanner across it against
   the model. The top-level tests still start at time 0, so the slot
   stamps, the TIME register and the log record times are not run across
   the wrap. Timeouts longer than 3,000 us are checked across the wrap
   only for staying live, because their expiry lies beyond any
   simulation.

Synthesis margins
   ``make synth`` met the 2,222 ps clock at the slow corner on release
   1.0 with +20.5 ps, in the flow table's age stage. Synthesis builds
   the whole design 100 ps inside the clock and reports the slack against
   the constraints, because it trades spare time for area until its own
   estimate is just met and then leaves some fan-out trees to layout, which
   its reports time up to about 120 ps later. Built to the constraints
   alone, the worst slack moved between +51.5 ps and -118.6 ps with changes
   of the RTL in other units (the last revision built that way missed by
   118.6 ps over 166 endpoints in the per-rule counters and the flow
   table's update loop). The margin at the clock is therefore thin, and a
   change of the RTL anywhere can move it by some 100 ps.
