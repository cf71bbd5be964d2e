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

``make formal``, ``make synth`` and ``make pnr`` stop with an error that
says they are not available yet. The SymbiYosys proofs of forwarding and
key uniqueness on a 2-bucket, 2-way flow table are not part of the
project yet. The full-size design has not been synthesized or timed,
and nothing has been placed or routed. The only timing figure is the
flow table's unit run (``make syn-ftab``), which meets 450 MHz only with
the synthesis tool's speed goal.

Mutants outside CI
------------------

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
