Known issues
============

This list holds every test that is known to fail, every missed target,
every check that is waived or left out of CI, and every weakness found by
a test, a probe or a reading of the design. A test named under failing
tests is run by ``make test`` and reported, but its failure does not
fail the target. Each such entry starts with the test name, as it stands
in ``KNOWN_FAIL`` in the Makefile, and gives the reason.

Failing tests
-------------

No test is known to fail.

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
formal-deep``, whose last step costs more than the rest of the run.
On this revision ``ftab_forward`` passed in CI in 245 s (192 s of
processor time), and ``ftab_forward_deep`` in 353 s (357 s) beside a
layout and two other proofs.

``ftab_keep`` runs at depth 18, the least at which a query 3 cycles
behind an insert in cycle 3 gives a result that its keeping check
compares. On this revision it passed in CI in 328 s (265 s of processor
time). On an earlier revision, run beside the other flow-table proofs of
``make formal`` at a load of 10 to 51, it stopped at its one-hour limit
with its last step undecided, so on a machine loaded that far the proof
fails CI.

Operations 6 and 7 cycles apart are checked by ``ftab_forward7`` (depth
17) and ``ftab_seq7`` (depth 20) only with some cycles between them kept
free of operations (cycles 6 to 8 and 5 to 8), because full runs to those
depths do not finish within the time limit. An operation 7 cycles behind
another is the first to read the bucket back from the RAM. Both run in
``make formal-deep``, and both passed on this revision beside a layout
and two other proofs: ``ftab_forward7`` in 190 s (203 s of processor
time) and ``ftab_seq7`` in 180 s (200 s).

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
port slots and a translated packet behind it. It runs in ``make
formal-deep`` and passed on this revision in 630 s (639 s of processor
time). Its cover run ``ftab_reach_proxy`` reached a SYN to the server in
step 14, a translated verdict in step 16 and a P8 in step 17. The harness leaves out a server's SYN+ACK one or two
slots behind the cookie ACK that creates its entry. ``ftab_proxy_p2``
(depth 16) runs without that assumption and ``ftab_codes`` (depth 15)
offers the unassigned action codes 5 to 7 as well, both in CI. The case
of a P2, a host insert that keeps the entry and two later operations of
the key is not compared with the reference, because their results leave
beyond the depth.

Every flow-table harness assumes that two packet operations of one port
enter at least three cycles apart, which the unit requires of its input
(``a_port_spacing`` in its bound checker). The harness issues packets only
in their port slots of the rotation, which already keeps that spacing, so
the assumption removes no case from the runs.

``ftab_forward_proxy`` (``make formal-deep``) runs the forwarding
properties of ``ftab_forward`` with the proxy harness of
``ftab_seq_proxy`` at depth 14, which checks the update stage for the
operations entering in cycles 3 to 7. It passed on this revision in 359 s
(371 s of processor time). The flow-table testbench
(``make test-ftab-quick``) also runs the order that is hardest for the
check stage: a P2, an RST with an invalid cookie that removes the entry,
a host insert of the key and a server's SYN+ACK in cycles 3 to 6, and a
second SYN+ACK in cycle 7, whose window check 6 (``a_checks_current``)
must not take the removed entry's DELTA.

No proof keeps ``a_flushed_behind``, the checker's assertion on the
registered flush tests of the write-back entry, because each task keeps
only the unit checker's properties that it lists. It runs in simulation,
and a wrong flush test would also break the forwarding and sequential
properties that the proofs keep.

SYN proxy
---------

The proxy rows are run by the directed exchange of the flow-table smoke
test (``make test-ftab_smoke_full`` and ``test-ftab_smoke_small``) and by
the random traffic of the flow-table unit testbench (``test-ftab-unit``,
``test-ftab-quick`` and ``test-ftab_wrap``), compared with the model. In
the random sequences a client sends on its own port and its server on the
other, the server's SYN+ACK comes at least 24 cycles after the client's
latest cookie ACK, and a proxied flow stays quiet for 15 cycles after a
host command on it. ``test-ftab_proxy_free`` drops those limits, so that
a SYN+ACK can follow the cookie ACK in the next cycle, and it passes at
seeds 3, 4, 9, 11 and 12.

Under the SYN flood of ``test-tb_proxy_load`` almost every cookie is
dropped at the full queue of ``m_axis1``, as the specification requires.
Port 1 sends its frames back to back at line rate, so its forwarded
frames hold the whole link, and the link meter does not drain once the
first 18 cookies have filled the 1,536 bytes of LINK_SLACK. The reset
value of LINK_RATE (0x1BC7) drains 0.0016 % more slowly than 100 Gb/s, so
under full traffic the meter creeps up by about one byte in 2,300 cycles.
At seed 1 the test sent 18 cookies for 3,000 SYNs (0.60 %) while port 1
sent 60-byte frames and none for 24,049 SYNs while it sent mixed sizes,
and ``make tb-proxy-load-full`` sent 18 for 25,000 and none for 197,656.
The 8 cookies left in the queue went out after port 1 stopped. A phase
with spare time on the reverse link is not part of the test.

Three packets of one flow in adjacent cycles (a P2, the server's SYN+ACK
and a client's packet) lie outside what the flow table accepts, because
two packet operations of one port must enter at least three cycles
apart. The bound checker asserts that spacing (``a_port_spacing``), and
every testbench of the flow table keeps to it. A P2 and a P8 in adjacent
cycles, or with one cycle between them, are handled as a sequential
table would, and the smoke test covers both.

Missed targets
--------------

``make pnr`` fails, because the equivalence proof of ``u_verdict`` gives
no answer within its budget (see Equivalence at reduced size below), so
this revision is not a release.

``.ci/run`` is not shown to pass in under 35 minutes on this revision
(see CI time below).

Layout at reduced size
----------------------

``make pnr`` lays out ``ard_top`` with the reduced table sizes of
``REDUCED_PARAMS`` in the Makefile. Its netlist holds 818,273 cells, of
which 235,958 are registers, and 342 RAM macros, far above the 40,000
cells aimed at for the reduced build. Most registers sit in the parsers,
the hash, the cookie unit, the flow-table pipeline and the label lines,
whose widths do not depend on the table sizes, so no choice of sizes
brings the whole top below that figure. The whole top is laid out rather
than each unit alone, because the hold misses of earlier layouts were at
the ports of the top. Synthesis and layout keep the twelve unit instances
as modules with the ports of their text, so that the routed netlist can
be proved equal to its RTL unit by unit.

On this revision the layout meets every check that the requirements set
(figures in the README), and it took about 16 minutes from synthesis to
the report on six cores, with a peak of 17.0 GB in detailed routing. Hold is closed by two settings of
``pnr/config.mk`` and one hook: a margin of 15 ps in the hold repairs of
the clock-tree and global-routing steps (``HOLD_SLACK_MARGIN``), and a
hold repair on the extracted wires after detailed routing, which took
the worst hold slack from -58.0 ps to +5.8 ps in its first round. Port
delays per corner are not used, so the virtual clock of the port delays
takes one latency for both corners and hold repair pads the port paths
by the difference of the two trees.

The top constraints make every path from ``aresetn`` false for synthesis
and for the layout up to placement, because the reset net is not
buffered before then. The layout removes that exception at the clock-tree
step and times every path from ``aresetn`` from there to sign-off, with
its minimum and maximum input delays. Its paths to the handshake outputs,
which ``aresetn`` gates so that no port takes a transfer in reset and
every port takes one in the first cycle after it, run from port to port
and are timed without clock latency against the period less the setup
uncertainty. Timed against the virtual clock instead, they pay the
spread of the clock tree across the corners twice, and in the first
layout with the reset paths timed they missed setup by 175.8 ps at WC
and hold by 108.8 ps at BC. Every output port carries a load of 5 fF
and every input but ``aclk`` a BUFx2 driver.

The hook of the floorplan step keeps two kinds of unit pins connected
through the timing repairs. The driver of every unit output that nothing
reads is marked, because the removal of dead logic would otherwise leave
such a port without a driver, and every net that reaches a unit input
that nothing inside the unit reads is marked, so that no repair buffers
it and leaves the old net on the unread pin with no driver. On this
revision the hook marked the drivers of 372 unread output bits, and 968
nets that reach 2,259 unread input bits, most of them the bits of the
operation bus that each unit leaves. ``u_rfc`` and ``u_label`` take only
the ``tbl_wdata`` bits that they read. A marked net gets no buffers, so
hold repair cannot pad a path that runs through it alone.

``make pnr-report`` checks every connection of the routed netlist with
the synthesis tool's own commands, and ``make pnr-netlist-check`` runs
the same check on any netlist. One lint run reads the whole netlist with
models of the library cells and fails on a net with no driver, an open
cell input or a pin of another width than its port. A second takes every
unit as a black box and fails on a net with no driver at a unit pin. A
third links the netlist with the cells and macros as boxes of their
libraries and fails on any input pin with no net, which finds an open
RAM macro input and an open unit input that the unit never reads. ``make
pnr-netlist-check-planted`` runs the check on three copies of the
synthesized netlist with deliberate test faults (a cut ``hash_salt0`` bit,
an open macro input, an open unread unit input), each of which fails it,
and on the unchanged netlist, which passes. On the routed netlist the
whole-netlist lint run reaches the work limit of its search for races
between clocks, and the check keeps that as a warning, so races at
clocks are not checked there. Its checks of drivers, loops and widths
run in full.

``make pnr-sim-smoke`` runs the smoke test and then a salted phase: both
hash salts are set to all ones and 200 SYNs are sent under an overlay
create rule, with the model built for the reduced flow table. On the
routed netlist of this revision it passes with 0 errors at cycle 2,171,
and ``make pnr-sim-reset`` passes too (every control output known for
200 cycles after reset).

Equivalence at reduced size
---------------------------

``make pnr-equiv`` proves a netlist equal to its RTL by parts: each of
the twelve unit instances against its own RTL at the reduced sizes that
the top hands it, then the top with every unit as a black box in both
designs. ``make pnr-equiv-synth`` runs the same jobs on the netlist of
synthesis with the units kept. Each job has two threads, 8 GB and one
hour. On the routed netlist of this revision every job passes except
``u_verdict``, which is undecided at its budget with the upper bits of
the byte count of both ports open (``a_count_reg`` of
``ard_verdict_port``, the count of a beat's ``tkeep`` bits). ``make
pnr-equiv-synth PNR_EQ_ONLY=u_verdict`` ends the same way on the
synthesized netlist (3,585 s, 3.9 GB, 4 compare points open).

The cause is known in part. The count is easy for the checker on its
own, and what stays open is the count inside the proof of the whole
unit, whose registers the checker has to pair first. A netlist of the
unit synthesized alone was proved in minutes when the checker was guided
by the intermediate netlists of that same synthesis, but the synthesis
of the reduced top writes them for the whole top as one flat module,
which the checker cannot use for one unit. Building each unit in a synthesis of its own and joining the units
into the top for the layout would give every unit proof its own guide;
that flow has not been built. The verdict unit synthesized alone with
the synthesis option that leaves out the rewrites hardest to prove was
proved equal without any guide in minutes, at no cost in cells or
slack. In a run by hand the reduced top synthesized with that option
missed its clock by 1 ps by the estimate of synthesis, and the proof of
its ``u_verdict`` had found no answer when it was stopped after 23
minutes; it has not been laid out.

The whole top is not proved flat, because the equivalence checker gave
no answer on it: with ``aresetn`` held low for two cycles and the
intermediate netlists of synthesis as a guide, a run on the flat
synthesized netlist used its 30-minute budget and 5.9 GB, and a run on
the flat routed netlist of release 1.0 its one-hour budget and 7.1 GB.

Note that the references of ``ard_label``, ``ard_age``, ``ard_ctl`` and
``ard_verdict`` hold unknown values (a read past the end of the
one-node label RAM of level 1, and unknown constants), where the
checker lets any value of the netlist pass, so a pass says nothing about
those bits.

Waived mutant rows
------------------

One row of the mutation table is waived, of the two that the flow
allows.

m17
   The row changes the reset value of a label level's bank bit, which is
   read only with its valid bit, and reset clears that. Since the label
   boundaries are compared in 32-bit chunks as the node leaves its RAM,
   eqy leaves 3 of 128 partitions of the RAM word (``node_next`` of
   levels 2 to 4) unproved, so ``make mutants-prove`` fails on it.

Weaknesses
----------

Margin of the reduced top in synthesis
   The synthesis of the reduced top for ``make pnr`` meets its clock by an
   estimate of 33 ps on this revision. With only the verdict unit's byte
   count moved into a module of its own and kept, the same synthesis
   missed by 51 ps in the flow table's write-back stage (from
   ``wb_updated`` to ``wb_live_at`` in ``ard_ftab_store``), because the
   cells it builds depend on the order in which it meets the gates, so a
   small change anywhere can move that path by tens of picoseconds.

VERSION register
   The VERSION register reads 0x00010000, the value of release 1.0. It is
   not changed for this revision, which is not a release.

Runs outside CI
   The long runs ``make tb-rate-full``, ``tb-proxy-load-full``,
   ``tb-proxy-mix-full`` (48 minutes at seed 1) and ``tb-churn`` (about
   460,000 cycles) and the deeper proofs of ``make formal-deep`` run by
   hand, because each would take CI past its half hour. ``make test``
   runs shorter forms of the first three and the collision target is
   checked in CI by ``make test-model_placement`` only.

Synthesis margins
   ``make synth`` meets with +70.5 ps on this revision, and the least
   margins lie in the flow table's update loop (+70.5 ps into
   ``res_client_maxwin_reg``), the link meter of the verdict unit
   (+109.9 ps) and the header stage of the parsers (+125.8 ps). Synthesis
   builds the whole design 100 ps inside the clock and reports the slack
   against the constraints, because it trades spare time for area until
   its own estimate is just met and leaves some fan-out trees to layout,
   which its reports time up to about 120 ps later. The cookie unit's
   half-round adds are built from 8-bit blocks whose nets carry the
   ``keep`` attribute, so that synthesis cannot join them into a ripple
   chain, as it did with the written prefix network before. A flow that
   ignores the attribute can join them again, and the kept nets also keep
   70 register bits of the last half round that nothing reads. The link
   meter and the flow table's check stage still use the written prefix
   adder of ``rtl/ard_adders.vh``. The option walk's first stage, which
   now also merges segments of four bytes, is its least margin in ``make
   syn-parse`` (+450.2 ps against +951.7 ps before).

Flush tests of the write-back entry
   The four registered flush tests of the write-back entry
   (``wb_flushed``) are checked for their values by ``a_flushed_behind``,
   not for the stage that reads each, so a stage wired to the wrong bit is
   caught only by the comparison with the model. The ``flush_near``
   sequence of ``test-ftab-unit`` answers a flow one to four slots behind
   a write of its entry, on both sides of a flush of its rule, and it
   fails with either of two such faults planted in copies.

Mutant baselines
   A mutant row's baseline is the result of its test in the same
   ``make`` run, built as that run builds it (with coverage in CI), while
   the mutant copy is built plainly in a fresh tree. A kill is therefore
   not shown to come from the fault alone. A row that changes nothing was
   run against ``test-ftab-quick`` and survived (310 s), which rules out a
   false kill for that test only.

Table fills
   A table-window fill writes one entry every three cycles, because the
   RFC unit acknowledges each table access two cycles after granting it,
   so a phase-0 port table of 65,536 entries takes 196,608 cycles. The
   specification allows it ("one per cycle at most"), but every top-level
   test that loads a whole policy spends most of its cycles there, 413,316
   of 504,185 in ``test-tb_proxy_load``, and that load is the largest part
   of the time of CI.

CI time
   The requirements aim CI at half an hour, and the target is a run of
   ``.ci/run`` under 35 minutes on a clean clone on an idle 8-core
   machine. A run on a clean clone of this revision with an empty HOME
   passed in 41 minutes 57 s, on a machine that also ran a synthesis and
   equivalence job by hand for part of the run. The
   tests ``tb_proxy_reset`` and ``tb_link_meter`` each load a policy,
   about 413,000 cycles each time (``tb_proxy_reset`` five times, in
   about 9 minutes), and row m47 runs against ``tb_link_meter`` in 753 s.
   The present schedule has not been measured on an idle machine.

   The jobs below take the most processor time. Their wall-clock times
   were taken on the shared machine, whose load stretches them by up to
   3.4 times their processor time, so only the processor time tells how
   long a job is in itself. The clean-clone run of an earlier revision
   spent 49 minutes in its first step for the same reason: the testbench
   build took 2,840 s at a load of about 50, while its compile needs
   about 1,400 s of processor time, or about 330 s on 8 idle cores.

   .. list-table::
      :header-rows: 1

      * - Job
        - Processor s
        - Wall s
        - Load
      * - ``test-tb_proxy_mix``
        - 1,037
        - 1,795
        - about 50
      * - ``test-tb_commit``
        - 1,034
        - 1,222
        - 13
      * - ``test-tb_rules``
        - 989
        - 1,510
        - 13
      * - ``test-ftab-unit`` with ``test-ftab_wrap``, build included
        - 936
        - 3,027
        - 26 to 39
      * - ``test-tb_proxy_setup``
        - 867
        - 1,724
        - about 50
      * - ``test-tb_proxy_modes``
        - 842
        - 1,707
        - about 50
      * - ``formal-run-ftab_keep`` (depth 18)
        - 745
        - 1,535
        - beside a CI run
      * - ``test-tb_bigframe``
        - 683
        - 1,154
        - about 50
      * - ``test-tb_capacity``
        - 677
        - 1,147
        - about 50
      * - ``test-tb_ageing``
        - 628
        - 1,385
        - about 50

   The first step of ``.ci/run`` now runs ``lint`` and ``elab`` beside
   the testbench build, on the cores that its last compiles leave idle,
   and ``CI_FIRST`` starts the jobs of the second step longest first by
   these figures. ``test-tb_commit`` and ``test-tb_rules``, which had
   stood near the end of that list, now come second and third. Row m23
   runs against ``test-mutants_ctl_tbl``, which kills it in 36 s instead
   of 101 s. No other row has a shorter test that kills it: ``test-mutants_ctl_cmd`` leaves m14 and m43 alive, and
   the slowest row, m20 (376 s), stays on ``test-ovlctl``, the only unit
   test of the overlay.

   The critical path is the testbench build, ``test-tb_proxy_mix`` and
   the coverage merge, about 1,430 s, both before and after the change.
   The run is bound by its processor time instead, about 28,100 s before
   and 27,100 s after, which 8 cores need 56 minutes for at these
   figures. These sums take the figures above, single runs of the other top-level tests,
   proofs and larger unit tests, one run of the whole mutant table, and
   about 1,900 s of assumed times for the smaller unit, four-state and
   review tests, which were not timed. The figures overstate the times
   of an idle machine by about 12 %, because a model of the order in
   which ``make -j8`` starts these jobs gives 4,034 s for the previous
   schedule, against the 3,553 s measured. The same model gives 3,556 s
   for the present schedule, or about 3,130 s (52 minutes) scaled by
   that ratio. The schedule
   alone cannot reach 35 minutes, which needs about 9,000 s less
   processor time. The two largest shares are the mutant rows (about
   5,700 s, most of it the simulator builds of their copies) and the
   table fills of about 20 top-level tests (about 250 s each).

   Copies built file by file through the compiler cache were tried for
   the flow-table rows. Reruns of rows m12, m16 and m27 with all their
   files in the cache took 41 to 45 s each instead of 167 to 184 s, but
   row m10, whose change reaches many of the 46 files, took 252 s against
   216 s for a copy built in one piece, so the copies are still built in
   one piece. The cache finds such files only with its
   ``include_file_mtime`` and ``include_file_ctime`` sloppiness, because
   Verilator writes its headers just before the compile.

SYN proxy captures
   The generated frames and translations that the proxy tests expect
   come from the generator's own SipHash-2-4 and frame builder, and the
   dry run (``make test-proxy_dryrun``) matches them with the model's.
   The time step T stays 0 in every test, because a step lasts about 67
   seconds, so the step wrap from 63 to 0 is reached only through cookies
   made for step 63 and stale steps 1 and 2. The capture runner waits
   for every predicted frame before a reset, so resets with generated
   frames still queued are run by ``tb_proxy_reset``, whose clients are
   driven from C with the cookies that the model gives. Its reset always
   falls after the first beat of a two-beat IPv6 cookie on ``m_axis1``,
   with a forwarded frame cut on ``m_axis0`` after 19 of its 30 beats,
   at every seed. A reset in the second beat of a generated frame, with a
   forwarded frame cut on ``m_axis1`` or with a log record leaving, is not
   run. The testbench checks that ready and valid outputs are low in reset
   only from the second reset edge on, so the rounds with a reset of one
   cycle do not check them in reset.

Link meter test
   ``tb_link_meter`` calibrates the delay of a LINK_RATE write from its
   own rounds and then assumes that every such write takes effect the same
   number of cycles after it is accepted, at every rate, where the
   specification only says within two cycles. It checks output 1 alone,
   with one LINK_SLACK value. The generator's own start check in
   ``dv/tb/tb_gen.c`` applies a LINK_RATE write when the test resumes after
   the write's response, not when the design does, so its meter can be off
   by a few cycles of drain after a rate change, which could give a false
   alarm or a miss in a test that changes the rate under traffic.

Random proxy mix
   ``tb_proxy_mix`` applies keys, commits and changes LINK_SLACK only
   with no packet in flight, because the specification lets each of them
   act anywhere within its write, so packets that meet them in flight are
   left to the directed proxy tests. At the seeds run no generated frame
   was dropped (GEN_DROP 0), so the merge's full queue is left to
   ``tb_proxy_load``. The clients take their next step from the model's
   verdicts, so the test finds a difference between the design and the
   model but not a fault that both share.

Byte counts
   The per-packet byte count that feeds the per-rule counters is 32 bits
   wide, so a frame of 4 GiB or more adds its length modulo 2^32, as the
   specification states. ``test-tb_bigframe`` counts frames just over
   16 MiB exactly, but no test sends a frame of 4 GiB or more, which would
   take about 67 million cycles.

Label RAM reads past the end
   The structural check warns that the label node RAMs, whose depths (1,
   9, 81 and 729) are not powers of two, can be read past their end. The
   design never does so in operation, and a bound checker asserts the
   address range after the first edge.

Small flow-table configurations
   The flow table can be built with one or two tables for the formal
   proofs. Those builds have been run only in a copy of the smoke
   testbench given a ``TABLES`` parameter, with the bound checker on,
   which raised no assertion. The smoke test does not pass there, because
   several of its directed cases expect an insert where the smaller table
   is already full.

Operation fields left to the command register
   The slot fills the key of every scan and flush, and the host state,
   timeout and rule of every packet and scan, from the running command of
   the command sequencer. That register holds data only and is not reset,
   so before the first host flow command these fields are unknown in the
   four-state simulator (and random in silicon). No result of those kinds
   depends on them, so the hash checker compares the key, canonical key and
   side only for packets, inserts, queries and deletes, and the host
   arguments only for host commands, and the flow-table checker compares
   key flags only for the kinds that carry a key. In the four-state smoke
   test no unknown value reached a bucket write, a verdict, a host result,
   a descriptor or a statistic. A later change that reads one of these
   fields for another kind is caught only where it changes a result that
   a test compares.

Checkers under random start values
   Verilator 5.052 fails an assertion of the form ``(a |-> b) and (c |->
   d)`` under ``disable iff`` at the first edge when the flops start from
   random values. The checkers avoid that form.

Checker messages and test sources
   In the four-state simulator the ``$error`` messages of the checkers
   print the values after the failing edge, not the sampled values that
   failed, except three messages of the slot checker. The smoke test's own
   checks passed in a copy of the design whose flow-table key compare never
   matched, which only ``a_flags_current`` caught, so the smoke test alone
   says little about the flow table. The top-level stream sources assume
   that ``s_axis*_tready`` is high out of reset: in a copy of the design
   whose parser raised it one cycle late, a source withdrew ``tvalid``
   before the beat was taken, which AXI4-Stream forbids. These were found
   with deliberate test faults in copies of the design.

Reference model
   The model cannot predict which log records the log FIFO discards, so
   statistics are compared only after traffic has drained, LOG_DROP is
   compared with the records that never came, and ``tb_overrun`` leaves
   the LOG_OVERFLOW interrupt out of its interrupt compares. The time of
   INIT_DONE and of the first scanner step are settings of the model, and
   tests rely only on bounds for them.

Salt bits held at a constant
   A hash salt bit that a netlist holds at a constant moves every bucket
   of a table by the same amount, so placement, collisions and verdicts
   stay as they were and no simulation sees it. With ``hash_salt0`` bit 3
   of ``u_hash`` tied to 0 in the synthesized netlist, ``make
   pnr-sim-smoke`` passed. The unit equivalence proofs and the connection
   check of ``make pnr-report`` catch such a fault, and the salted smoke
   run catches a salt bit with no driver.

Time wrap
   The microsecond time wraps every 2^32 us (about 71.6 minutes), which
   no test reaches from reset. The flow-table unit testbench starts the
   time shortly before the wrap instead, and ``test-ftab_wrap`` checks the
   flow table, the state machine and the scanner across it against the
   model. The top-level tests start at time 0, so the slot stamps, the
   TIME register and the log record times are not run across the wrap.
   Timeouts longer than 3,000 us are checked across the wrap only for
   staying live, because their expiry lies beyond any simulation.
