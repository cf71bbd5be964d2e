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

Flows not yet available
-----------------------

``make formal`` and ``make synth`` stop with an error that says they are
not available yet. The SymbiYosys proofs of forwarding and key uniqueness
on a 2-bucket, 2-way flow table are not part of the project yet. The
full-size design has not been synthesized or timed. The only full-size
timing figure is the flow table's unit run (``make syn-ftab``), which
meets 450 MHz only with the synthesis tool's speed goal.

Coverage and mutants outside CI
-------------------------------

``make coverage`` runs every unit and top-level test with Verilator's
coverage and measured 99.0 % of the RTL's line points and 99.7 % of its
branch points, but it fails, because 2 of the 95 cover points of the
test plan are never hit: ``cp_keyq_both_depth8`` (both key FIFOs full in
one cycle, which needs overrun-rate traffic on both ports at once) and
``cp_cnt_sweep_with_update`` (a packet counted while a CNT_CLEAR of every
rule sweeps the counters). The run takes about 22 minutes on 8 cores, so
it is not part of the CI command yet.

``make mutants`` in CI runs the rows of the parser, slot, verdict, label,
RFC, overlay and control units. The rows of the flow table and the state
function take about five minutes each and run only by hand
(``make mutants MUTANT_UNITS="ftab state"``). Their results are in the
mutation document.

Missed or unmeasured targets
----------------------------

The collision target (fewer than 1 in 1,000 inserts falling back at 85 %
occupancy) is measured in the model at full scale (``make
model-placement``). On the RTL, ``test-review_placement`` reaches 85 %
occupancy and runs 800 host inserts there, far too few to measure the
target itself.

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

``make pnr-eqcheck`` on the second run's routed netlist ended without an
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

REMOVE statistic
   The flow table pulses REMOVE once per operation, so a scanner step
   that removes several entries counts once. The specification now says
   so, but the count is not a count of entries.

Log discard count
   Log discards are counted through a queue of up to 7 pending pulses.
   Two discards in every cycle, which needs overrun-rate traffic on both
   ports, would saturate it and undercount LOG_DROP.

Byte counts
   The per-packet byte count that feeds the per-rule counters is 24 bits
   wide, so a frame over 16 MiB would wrap.

Label RAM reads past the end
   The structural check warns that the label node RAMs, whose depths
   (1, 9, 81 and 729) are not powers of two, can be read past their end.
   The design never does so in operation, and a bound checker asserts
   the address range after the first edge.

Flow-table file size
   ``rtl/ard_ftab.v`` holds about 1,000 lines that are not blank or
   comment, over the guideline of about 600 lines of logic, although
   most of them are declarations and port maps.

Checkers under random start values
   Verilator 5.052 fails an assertion of the form
   ``(a |-> b) and (c |-> d)`` under ``disable iff`` at the first edge
   when the flops start from random values. The checkers avoid that form.

Reference model
   The model cannot predict which log records the log FIFO discards, so
   statistics are compared only after traffic has drained. The time of
   INIT_DONE and of the first scanner step are settings of the model,
   and tests rely only on bounds for them.

Synthesis margins
   The units other than the flow table were synthesized by their
   designers at the slow corner during development, outside any make
   target, and those figures are not claimed here. The parser's
   area-optimized build had only a few picoseconds of slack.
