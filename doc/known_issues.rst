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

``make pnr`` stops with an error that says it is not available yet, and
nothing has been placed or routed.

Bounded flow-table proofs
-------------------------

The flow-table proofs of ``make formal`` are bounded at 14 and 18 cycles
from reset, and they narrow the TCP numbers and the timeouts to 4 bits
(see the formal proofs document). Longer histories, such as an entry that
is updated several times before it expires, and sequence wrap are left to
simulation.

Mutants outside CI
------------------

``make mutants`` runs every row of the table in CI, the flow-table and
state rows included. The equivalence proof of m17 takes about 14
minutes, so it runs only in ``make mutants-prove``, outside CI, and
``make mutants`` accepts the row on its recorded status.

The equivalence proof of mutant row m17 (``make mutants-prove``) fails
since the label boundaries are compared in chunks as the node leaves its
RAM. The fault itself is unchanged (the reset value of a level's bank
bit, which is read only with its valid bit), but eqy no longer proves
the new partitions of the RAM word (``node_next`` of levels 2 to 4) and
reports 3 of 128 partitions unproved after about 5 minutes. With those
nets grouped with the valid pipeline, the proof did not finish within
11 minutes, and with them left unmatched not within 21 minutes (the
proof before the change took about 14). The row is therefore an
unproved survivor until its proof configuration is reworked.

Missed or unmeasured targets
----------------------------

The collision target (fewer than 1 in 1,000 inserts falling back at 85 %
occupancy) is measured in the model at full scale (``make
model-placement``) and on the RTL by ``make tb-churn`` (100,000 inserts
at 85 %). ``tb-churn`` runs outside ``make test`` because it takes about
460,000 cycles.

``make synth`` meets the 2,222 ps clock at the slow corner with +79.6 ps,
but ``make syn-ftab``, which synthesizes the flow table alone with the
same options at 2,220 ps, misses by 93.7 ps over 111 endpoints. They lie
in the update loop (from ``wb_scan`` to ``wb_entry`` in ``ard_ftab``)
and in the candidate's window sums (from ``ctx_f2`` to
``scaled_end_reg`` in ``ard_ftab_cand``). Synthesis trades every spare
picosecond for area, so margins of a few tens of picoseconds move
between runs with unrelated changes of the RTL.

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
