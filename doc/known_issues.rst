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
table of 2 buckets by 2 ways. ``ftab_forward`` (depth 15) checks that the
update stage sees the table as a sequential table would, for operations
1 to 5 cycles apart, and ``ftab_seq`` (depth 17) compares every result of
the operations that enter in cycles 3 to 5 with a reference that applies
them one at a time. The first operation enters in cycle 3, and its result
leaves 10 cycles later and is checked one step after that, so depth D
compares the operations entering in cycles 3 to D - 12. Operations 6 and
7 cycles apart are checked by ``ftab_forward7`` (depth 17) and
``ftab_seq7`` (depth 20) only with some cycles between them kept free of
operations (cycles 6 to 8 and 5 to 8), because full runs to those depths
do not finish within the time limit, and they run outside CI
(``make formal-deep``), because under the load of a CI run they take
about 12 minutes each. An operation 7 cycles behind
another is the first to read the bucket back from the RAM. The harness
narrows TCP numbers and timeouts to 4 bits, so sequence wrap is left to
simulation, and the choice of the emptiest candidate across tables is
left to the unit testbench. The reference does not check the forward bit
of a no-policy or collision verdict, because the unit reads those
settings in its update stage.

``ftab_seq_proxy`` runs the same reference with the SYN proxy: rows P1
to P12, the cookie RST of row 9 under the RST gap, the proxied-entry
fields (PXY, DELTA, MSSC, CWS and SENT) and the host insert that keeps
them. Besides the verdicts, host results and statistics that
``ftab_seq`` compares, it checks the translation fields of every
verdict, every descriptor with its port and the proxy statistics. The
proxied-entry fields are checked through the descriptors and
translations that read them. Its harness applies a key in a free cycle,
offers the actions DENY to PROXY and gives each operation a free cookie
result within what the specification allows: the cookie of an ACK is
ACK - 1, it can be valid only once a key is applied and when its STEP is
the current or the previous step, and its MSS is PX_MSS of the cookie's
class. The cookie of a SYN is free, because the table only passes it on.
PX_ADV.WSCALE, PX_RST_GAP and PX_RESEND are free and held from reset.
The run passes at depth 19, which compares the operations entering in
cycles 3 to 7: a P2, a P8 in the next round of port slots and a
translated packet behind it. It took 954 s
(``make formal-ftab_seq_proxy``, 936 s of processor time, on a machine
with a load of about 6 on 8 cores), of which its last step took about 10
minutes, so depth 20 would not finish in 20 minutes on one core. The run
is therefore in ``make formal-deep`` and not in CI. The cover run
``ftab_reach_proxy`` (also ``make formal-deep``, depth 18) reaches the
SYN descriptor of a P2, the PX_ESTAB count of a P8 and a translated
verdict, whose checks fall in steps 14, 17 and 16, inside the depth of
the proxy run.

The 4-bit TCP numbers leave out more with the proxy. The cookie of an
ACK is then 0 to 14 or 0xFFFFFFFF, so the run sees only two kinds of
cookie: MSS class 0 with key slot 0, step 0 and a window scale of 0 to
14, and MSS class 3 with key slot 1, step 3 and no window scale.
SEQ - DELTA and ACK + DELTA wrap only through DELTA, and the time moves
too little for PROXY_SYN_SENT to expire or for P5 to resend unless
PX_RESEND or the timeout register is small. As in the other runs, a
flow's side is not tied to its port.

The harness of ``ftab_seq_proxy`` leaves out a server's SYN+ACK one or
two slots behind the cookie ACK that creates its entry, because the
update stage handled both wrongly when the run was set up, and it has
not been run again without that assumption. ``ftab_proxy_p2`` is the
same run without it, at depth 16, and ``ftab_codes`` offers the
unassigned action codes 5 to 7 as well, at depth 15. Both found faults
of the design, which are now fixed:

* A cookie ACK that makes an entry by P2, with the server's SYN+ACK in
  the next slot, got P10 instead of P8, because the update stage
  compared the ACK with the END of an ordinary insert. With a cycle
  between them the SYN+ACK got P8, but with DELTA taken from the entry
  as it was before the P2, so the window update to C carried SEQ 1
  instead of the cookie + 1 and every later translation was off.
* A packet under codes 5 to 7, from a rule or from DEFAULT_ACTION, was
  not taken as DENY. A lone SYN that missed the table was dropped with
  NO_ENTRY instead of DEFAULT, and a stateless packet was forwarded.

On this revision ``ftab_proxy_p2`` passes in 150 s and ``ftab_codes`` in
129 s (``make formal-ftab_proxy_p2`` and ``make formal-ftab_codes``), and
both run in CI.

Two other adjacent-slot cases, fixed with the first and covered by the
smoke test, are not reached. One needs three packets in a row, which the
slot rotation of the harness never issues. The other needs a P2, a host
insert that keeps the entry and two later operations of the key, and
their results leave beyond the depth. The unit checker's forwarding properties (``ftab_forward``) have not been run
with the proxy harness.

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

One case of operations of one flow in adjacent cycles is known to be
handled wrongly by the update stage. When a P2, the server's SYN+ACK
(P8) and a client's packet follow each other in three adjacent cycles,
the client's packet translates its acknowledgment with the delta that
the P8 would have made from the DELTA read before the P2, instead of the
one made from the cookie. The slot rotation never puts three packets in
a row, and the server cannot answer before the SYN to it has left, so
this is reached only by a harness that issues operations freely. The
same P2 and P8 in adjacent cycles, or with one cycle between them, are
handled as a sequential table would, and the smoke test covers both.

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
this revision, with +56.1 ps and no failing endpoint (1,758,700 cells,
2.65 mm2, 3,640 RAM macros). Every run was built 100 ps inside the clock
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
   * - This revision
     - +56.1 ps
     - 0
     - 0
     - one half round of the cookie unit; the flow table at +118.2 ps and
       the link meter at +139.1 ps

The cookie unit alone (``make syn-cookie``) meets by 231.0 ps and the
output merge alone (``make syn-verdict``) by 325.6 ps, so the whole
design runs these units far closer to the clock than their own runs.

``make syn-ftab``, which synthesizes the flow table alone with the same
options at 2,220 ps, misses on the revision that adds the SYN proxy. Its
first run missed by 216.0 ps over 14 endpoints, in the window checks
made with a translated acknowledgment (``maxend_grows_x1_u`` and
``maxend_grows_xs_u``) and in the limit plus the delta of a P8 one
ahead (``ack_limit_x1_u``). Three attempts to fix those paths followed.

.. list-table::
   :header-rows: 1

   * - Revision
     - Worst setup slack
     - Total negative slack
     - Failing endpoints
   * - Zero test of the limit sum without a carry chain, stored delta and
       scale picked after the compares and adds
     - -149.7 ps
     - -2.88 ns
     - 81
   * - 16-bit halves of the delta adds and the registered limit of the
       operation one ahead
     - -267.3 ps
     - -5.73 ns
     - 258
   * - Adjacent-slot fixes, time since SENT formed a stage early, candidate
       DELTA and SENT taken from registers, valid bits of the loop merged
       from their own registers, split output adds
     - -128.2 ps
     - -8.46 ns
     - 102

That revision clears the paths that the previous run named: the resend
compare (``rel_f4`` to ``resend_due_u``), the write-back merge select
into ``wb_live_at``, ``wb_entry`` and the response registers, and the
candidate's DELTA into ``new_delta_f4`` and ``ack_stored_f4``. Its run
misses on these paths:

* ``ack_limit_f4`` to ``maxend_grows_xs_u[3]`` (-128.2 ps, 5 endpoints),
  the limit at the scale one ahead plus the stored delta against MAXEND.
  Adding that limit and the delta a stage early was tried twice, and the
  add then missed by 62.9 ps and 112.7 ps in the earlier stage, because
  the scale one ahead and a SYN's zero scale pick the limit late in it.
* The update loop (-120.1 ps, 95 endpoints in ``wb_entry`` and
  ``wb_live_at``), from the flush mark of the entry written one ahead
  (``wb_entry[304]``) through the liveness correction, the hit and the
  state machine to the window records of the new entry. The loop itself
  did not change, and it met with +26.4 ps in one intermediate run.
* ``wb_updated`` through the write two ahead to ``check_4_xs_u``
  (-94.4 ps, 2 endpoints).

Synthesis is deterministic on one RTL (two runs of that revision gave the
same figures), but its results move by some 150 ps with small changes
elsewhere. Over the six runs of that revision and the intermediate ones
the worst slack lay between -328.5 ps and -88.2 ps. The best (-88.2 ps,
-0.41 ns over 11 endpoints) came from an intermediate revision, whose
remaining paths were then fixed, while the unchanged loop moved from
+26.4 ps to -120.1 ps. Synthesis took its own estimate as met in every
run, and it trades spare time for area against that estimate, so many
adds near the limit are built as ripple chains.
The action-code fix that followed changes the flow table's context
stage, and ``make syn-ftab`` was not rerun after it. In the whole design
(``make synth``, above) the flow table's worst paths are those of the
update loop.
Before the proxy the unit missed by 142.3 ps over 59 endpoints on paths
into ``end_limit_f4`` and ``ack_limit_f4``, and its best run met with
+22.3 ps, after the flow table was split.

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
819,658 cells, of which 236,213 are registers, and 342 RAM macros, far
above the 40,000 cells aimed at for the reduced build. Most
registers sit in the parsers, the hash, the cookie unit, the flow-table
pipeline and the label lines, whose widths do not depend on the table
sizes, so no choice of sizes brings the whole top below that figure. The
whole top is laid out rather than each unit alone, because the hold
misses of the earlier layouts were at the ports of the top. Synthesis
and layout keep the twelve unit instances as modules with the ports of
their text, so that the routed netlist can be proved equal to its RTL
unit by unit.

The layout target is still missed. Its best figures come from the first
layout with the SYN proxy, on an older revision, which routed every net
with no router DRC violation and met setup and hold at both corners, but
failed ``make pnr-report`` on 23 nets with no driver (see the hook
below), so its top could not be proved equal to its RTL.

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

That layout held 1,098,459 standard cells and 342 macros, 267,993 um2
of cells in a core of 611,061 um2 (43.9 % utilization). Its stages took
110 minutes on three cores, with a peak of 16.6 GB in detailed routing.
The layout of the current revision (the layout's revision below) was
started with ``PNR_CORES=4`` on a machine whose memory other builds
held, and it had not passed global placement when this was written, so
``make pnr-report`` and ``make pnr-equiv`` on its routed netlist have
no figures yet. The estimate of its synthesis misses the clock by 88 ps.
In the earlier layout the repairs of the clock-tree step closed such a
miss (136.5 ps).

Hold is closed by two settings of ``pnr/config.mk`` and one hook: a
margin of 15 ps in the hold repairs of the clock-tree and global-routing
steps (``HOLD_SLACK_MARGIN``), and a hold repair on the extracted wires
after detailed routing. Port delays per corner are not used, so the
virtual clock of the port delays takes one latency for both corners and
hold repair pads the port paths by the difference of the two trees.

The hook of the floorplan step keeps two kinds of unit pins connected
through the timing repairs:

* The driver of every unit output that nothing reads is marked, because
  the removal of dead logic would otherwise leave such a port without a
  driver.
* Every net that reaches a unit input that nothing inside the unit reads
  is marked, so that no repair buffers it. A repair that buffered such a
  net moved its driver and its other loads to a new net and left the old
  one on the unread pin with no driver. In the first layout with the
  proxy that left 23 nets of ``tbl_wdata`` between ``u_ctl``,
  ``u_label`` and ``u_rfc`` without a driver.

On the layout's revision the hook marked the drivers of 372 unread
output bits, and 2,104 nets that reach 3,407 unread input bits, none of
them with more than 11 loads. Most of the unread input bits are the
1,136 bits of ``tbl_wdata`` above the 16 that ``u_rfc`` reads and the
bits of the operation bus that each unit leaves. A marked net gets no
buffers, so hold repair cannot pad a path that runs through it alone.
Giving ``u_rfc`` and ``u_label`` only the ``tbl_wdata`` bits that they
read would remove 1,148 of those pins. That change passes ``make lint
elab``, ``test-rfc``, ``test-label`` and ``test-tb_smoke``, but it is
not in the layout's revision, because ``test-tb_rules`` and
``test-tb_capacity`` had not finished on it in time.

``make pnr-report`` checks every connection of the routed netlist with
the lint of the synthesis tool, and ``make pnr-netlist-check`` runs the
same check on any netlist. The first run reads the whole netlist with
models of the library cells and fails on a net with no driver, an open
cell input or a pin of another width than its port. The second takes
every unit as a black box and fails on a net with no driver at a unit
pin, also one that the unit does not read. The synthesized netlist of
the layout's revision passes both runs, and a copy in which bit 0 of
``hash_salt0`` at ``u_hash`` is cut from its driver fails both. The
netlist written after the floorplan step of a trial layout, with the
hook in place, passes both as well.

``make pnr-sim-smoke`` runs the smoke test and then a salted phase: both
hash salts are set to all ones and 200 SYNs are sent under an overlay
create rule, with the model built for the reduced flow table. On the
synthesized netlist of the layout's revision it passes with 0 errors at
cycle 2,171, and ``make pnr-sim-reset`` passes too (every control output
known for 200 cycles after reset). Neither has run on its routed
netlist yet. With one ``hash_salt0`` bit of ``u_hash`` left without a
driver in the synthesized netlist of an earlier revision, the salted
phase failed with unknown control outputs and missing beats.

Equivalence at reduced size
---------------------------

``make pnr-equiv`` proves a netlist equal to its RTL by parts: each of
the twelve unit instances against its own RTL at the reduced sizes that
the top hands it, then the top with every unit as a black box in both
designs. ``make pnr-equiv-synth`` runs the same jobs on the netlist of
synthesis with the units kept. Each job has two threads, 8 GB and one
hour.

On the synthesized netlist of the layout's revision every job passes
(``make pnr-equiv`` with ``PNR_EQ_NETLIST``, run in parts side by side
with ``PNR_EQ_ONLY``, on a loaded machine). The first runs of
``u_verdict`` and ``u_ftab`` were killed by the kernel when the machine
ran out of memory, and the figures below are from their second runs.
The routed netlist has not been proved yet, because its layout has not
finished.

.. list-table::
   :header-rows: 1

   * - Job
     - Time (s)
     - Peak memory (MB)
   * - ``u_verdict``
     - 1,668
     - 2,545
   * - ``u_parse0``
     - 1,000
     - 557
   * - ``u_parse1``
     - 827
     - 559
   * - ``u_ftab``
     - 470
     - 1,454
   * - ``u_label``
     - 294
     - 755
   * - ``u_slot``
     - 141
     - 371
   * - ``u_ctl``
     - 134
     - 457
   * - ``u_cookie``
     - 77
     - 557
   * - ``u_ovl``
     - 76
     - 365
   * - ``u_hash``
     - 72
     - 442
   * - ``u_rfc``
     - 53
     - 243
   * - top, units as boxes
     - 8
     - 153
   * - ``u_age``
     - 3
     - 139

``u_verdict`` is the longest job, because synthesis builds the count of
the set bits of a beat's ``tkeep`` (``a_count_reg``) as an adder tree in
its own order, which the checker has to find without hints. On the
synthesized netlist of the revision before the layout's it passed in
1,227 s, and on an earlier revision it found no answer within 30
minutes, so the budget of every job is an hour. A form of the RTL that
counts each group of 16 bits in the read stage and adds the four groups
in the next was tried on a copy, and it had found no answer after
1,260 s when it was stopped, so the RTL keeps its one count. Given to a
trial of this job as hints, the synthesis stages were not read, because
they are written for the whole top and its ports.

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
