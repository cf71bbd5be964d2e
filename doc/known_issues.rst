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

No test is known to fail.

Bounded flow-table proofs
-------------------------

Every flow-table proof of ``make formal`` except ``ftab_epoch`` is
bounded and runs on one table of 2 buckets by 2 ways. ``ftab_forward``
(depth 15) checks that the update stage sees the table as a sequential
table would, for operations 1 to 5 cycles apart, and ``ftab_seq`` (depth
17) compares every result of the operations that enter in cycles 3 to 7
with a reference that applies them one at a time. Operations 6 and 7
cycles apart are checked by ``ftab_forward7`` (depth 17) and
``ftab_seq7`` (depth 20) only with some cycles between them kept free of
operations (cycles 6 to 8 and 5 to 8), because full runs to those depths
do not finish within the time limit. An operation 7 cycles behind
another is the first to read the bucket back from the RAM. The harness
narrows TCP numbers and timeouts to 4 bits, so sequence wrap is left to
simulation, and the choice of the emptiest candidate across tables is
left to the unit testbench. The reference does not check the forward bit
of a no-policy or collision verdict, because the unit reads those
settings in its update stage.

One counterexample was seen with a timeout register of 0 us, which the
specification refuses (registers take 1,000 us and more): an ACK one
microsecond after a create and a SYN+ACK in the same microsecond used a
window scale of 0 instead of the stored 1. With every register held at
2 us or more the proof found nothing through 13 cycles and did not
decide 14 within 10 minutes, so the case is neither shown reachable nor
ruled out.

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

``make synth`` misses the 2,222 ps clock at the slow corner on this
revision by 200.2 ps, with a total negative slack of 337.8 ps over 7
endpoints. Six lie in the flow table's window checks (from ``rel_f4`` in
``ard_ftab_ctx`` to ``check_1_u`` in ``ard_ftab_fwd``), where the
relation to the operation ahead selects the values that every compare
reads, and one in the IPv6 extension-header walk of the port 0 parser
(from ``p3_onehot_reg`` to ``l4_index_out`` in ``ard_parse_ext``,
-2.2 ps), where two header steps and the index offset share one cycle.
The best run met the clock with +79.6 ps, on the revision before the
flow table's time-wrap fix (design review row RV-7). A later change that
compared every version of the entry and let the relation pick only a
result bit met it with +79.4 ps, but the proofs' front end could not
read its netlist (multiple drivers of a constant), so it was taken back
before this revision. Synthesis trades spare time for area and relaxes
the whole clock once one path is out of reach, so these margins move by
some 100 ps with unrelated changes of the RTL.

``make syn-ftab``, which synthesizes the flow table alone with the same
options at 2,220 ps, misses by 114.4 ps over 33 endpoints on this
revision, in the candidate's window sums (from ``ctx_f2`` to
``scaled_end_reg`` in ``ard_ftab_cand``). Its best run met with +22.3 ps,
after the flow table was split.

The collision target (fewer than 1 in 1,000 inserts falling back at 85 %
occupancy) is met in the model at full scale (``make model-placement``)
and on the RTL by ``make tb-churn`` (100,000 inserts at 85 %), which runs
outside ``make test`` because it takes about 460,000 cycles.

Layout at reduced size
----------------------

``make pnr`` lays out ``ard_top`` with the reduced table sizes of
``REDUCED_PARAMS`` in the Makefile. Its netlist holds 476,562 cells, of
which 146,129 are registers, and 308 RAM macros, far above the 40,000
cells aimed at for the reduced build. Most registers sit in the
parsers, the hash, the flow-table pipeline and the label lines, whose
widths do not depend on the table sizes, so no choice of sizes brings the
whole top below that figure.

The layout misses hold at the port inputs. After the clock tree the
insertion delay is 481 to 773 ps, and ``syn/ard_top.sdc`` times every
port against the ideal clock at the port, so an input with its minimum
delay of 50 ps arrives about 650 ps before the capturing register's clock
edge. The first run (``make pnr``) found 28,056 hold violations after the
clock tree. Its hold repair had inserted 37,568 delay buffers and brought
the worst hold slack from -648.0 ps to -488.7 ps (total -176 ns) when it
was stopped after 45 minutes, still at the clock-tree step. Setup after
the post-tree repair was -21.1 ps, at ``s_axil_wready``, whose output
path also pays the tree's latency. The port delays have to be given
against a clock that carries the tree's latency (a virtual clock that
the layout aligns to the tree) before the layout can close.

A second run started from the first run's placement with the hold repair
turned off (``HOLD_SLACK_MARGIN=-700`` given to the flow by hand), so
that it could reach routing. After its clock tree the worst setup slack
was -2.8 ps (``s_axil_wready``) and the worst hold slack -648.0 ps, with
a total of -2,397 ns. After global routing and its repair, setup was met
(+23.6 ps), hold was -677.3 ps (total -2,586 ns), and 1,805 tracks
remained overflowed on 1,761 global-routing edges. Detailed routing then
finished with no DRC violation and no unrouted net, and the report script
that ``make pnr-report`` runs gave the figures below. The worst hold path
of the final timing report runs from an input port (``s_axil_wdata[6]``
to ``u_ctl.u_axil.w_data_reg[6]``). Because the hold repair was off, the
hold figures also cover register paths that the repair would pad.

.. list-table::
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Worst setup slack (ps)
     - +78.3
     - +701.4
   * - Worst hold slack (ps)
     - -590.9
     - -341.4

The layout holds 591,466 standard cells and 308 macros, 200,445 um2 of
cells in a core of 481,310 um2 (41.6 % utilization).

``make pnr-equiv`` on the second run's routed netlist ended without an
answer after its 30-minute budget (exit 2), because the job named no
reset and no relation between the registers was found from an arbitrary
start state. The job now names ``aresetn`` low for two cycles, and has
not been run since. The same job on the synthesized netlist of the reduced top gave no answer
within its 30-minute budget (exit 2, budget exhausted, on a machine
shared with seven other jobs), so the equivalence of the reduced netlist
with its RTL is unproven. A second try that pairs the registers one to
one ended without an answer too (exit 2), because some registers of the
reference have no partner in the netlist.

Weaknesses
----------

Table fills
   A table-window fill writes about one entry every three cycles, so a
   phase-0 port table of 65,536 entries takes about 196,000 cycles. The
   specification allows it, but policy loads dominate the test time.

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
   The flow table's window checks and update loop, and the IPv6
   extension-header walk of the parsers, sit within a few tens of
   picoseconds of the clock in ``make synth``. Synthesis trades spare time
   for area, so these margins move by tens of picoseconds between runs
   with unrelated changes of the RTL.
