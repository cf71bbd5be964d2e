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

``review_stats``
   Two statistics count short on the current RTL. A scanner step that
   reclaims several expired or flushed entries of one bucket index adds
   one to REMOVE instead of one per entry (5 entries gave 1, the model 5,
   both after expiry and after a flush). During a 30-cycle burst in which
   both ports discard a log record in every cycle, LOG_DROP falls short
   by the cycles beyond the first 7 (83 counted, 106 records discarded),
   and a clear of LOG_DROP accepted 2 cycles after both ports discarded a
   record leaves it at 1, where 0 or 2 is expected. The statistics fix of
   the RTL covers all three, and the test passes with it merged.

``ftab-unit``
   The reference model now adds every entry that an operation removes to
   REMOVE, up to 32 for one scanner step, as the specification asks. The
   flow table still reports one removal per operation, so the sequences
   ``bucket`` (REMOVE 11 expected, 6 seen) and ``expiry`` (18 expected, 5
   seen) fail their statistics check. The test is expected to pass once
   the statistics fix of the RTL, with the testbench counting the flow
   table's per-cycle increment, is merged.

Flows not yet available
-----------------------

``make synth`` and ``make pnr`` stop with an error that says they are not
available yet. The full-size design has not been synthesized or timed,
and nothing has been placed or routed. The only timing figure is the
flow table's unit run (``make syn-ftab``), which meets 450 MHz under the
project's synthesis options with +22 ps of worst setup slack. That
margin is small against the few hundred picoseconds by which results of
that synthesis moved between small changes of the RTL.

Bounded flow-table proofs
-------------------------

The flow-table proofs of ``make formal`` are bounded at 14 and 18 cycles
from reset, and they narrow the TCP numbers and the timeouts to 4 bits
(see the formal proofs document). Longer histories, such as an entry that
is updated several times before it expires, and sequence wrap are left to
simulation.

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
model-placement``) and on the RTL by ``make tb-churn`` (100,000 inserts
at 85 %). ``tb-churn`` runs outside ``make test`` because it takes about
460,000 cycles.

Weaknesses
----------

Table fills
   A table-window fill writes about one entry every three cycles, so a
   phase-0 port table of 65,536 entries takes about 196,000 cycles. The
   specification allows it, but policy loads dominate the test time.

Byte counts
   The per-packet byte count that feeds the per-rule counters is 32 bits
   wide, so a frame of 4 GiB or more adds its length modulo 2^32, as the
   specification states.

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
   statistics are compared only after traffic has drained. The time of
   INIT_DONE and of the first scanner step are settings of the model,
   and tests rely only on bounds for them.

Synthesis margins
   The units other than the flow table were synthesized by their
   designers at the slow corner during development, outside any make
   target, and those figures are not claimed here. The parser's
   area-optimized build had only a few picoseconds of slack.
