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

``make formal`` and ``make pnr`` stop with an error that says they are
not available yet. The SymbiYosys proofs of forwarding and key
uniqueness on a 2-bucket, 2-way flow table are not part of the project
yet, and nothing has been placed or routed.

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
model-placement``). On the RTL, ``test-review_placement`` reaches 85 %
occupancy and runs 800 host inserts there, far too few to measure the
target itself.

``make synth`` synthesizes the full-size design at the slow corner and
misses the 2,222 ps clock by 117 ps, with a total negative slack of
2.3 ns over 37 endpoints. 36 of them lie in the flow table's update loop
(from ``ctx_f2`` to ``live_f3`` and ``live_ahead_f3`` in ``ard_ftab``),
which also misses by 238 ps when the flow table is synthesized alone
with the same options (``make syn-ftab``). The other is in the IPv6
extension-header walk of the port 0 parser (from ``p3_onehot_reg`` to
``l4_index_out`` in ``ard_parse_ext``) at -16 ps, where two header steps
and the index offset share one cycle. Synthesis relaxes the whole clock
once one path is out of reach, as its log says, and the margins of the
other paths then move by some 70 ps with unrelated changes of the RTL.
Every path outside the flow table must therefore be timed again after
the flow-table loop is fixed.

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
