Mutation testing
================

The mutation flow plants one-line faults in copies of the RTL and checks
that the tests catch them. The faults are deliberate test bugs. They are
listed in ``dv/mutants/mutants.tsv`` and are only ever applied to a copy of
the sources in the build folder, never to the shipped RTL, and no switch
in the design turns them on.

The table holds 30 rows across the units, half in control logic and half
in the datapath. Each row names the file and line, the old and the new
text, and the test that is expected to catch the fault. A fault that no
test catches needs a new test or a proof that it is equivalent to the
original, and at most two rows of the table may be waived, each with its
reason.

Running the flow
----------------

Run the rows of the units whose tests pass with::

    make mutants

``make mutants`` first runs each named test once on an unchanged copy of
the sources (the baseline). It then copies the sources once for every
row into ``build/mutants/ID/tree``, changes the one line, and runs the
row's test there with ``make``. At the end it prints one line per row and
fails unless every selected row is killed, proved equivalent or waived.
The summary is also written to ``build/mutants/summary.tsv``, and the log
of each run stays in ``build/mutants/ID/tree/run.log``.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``MUTANT_UNITS``
     - ``parse slot verdict label rfc ovl ctl``
     - Units whose rows run, or ``all``
   * - ``MUTANT_JOBS``
     - 4
     - Copies that are built and run at once
   * - ``MUTANT_MAKEFILES``
     - empty
     - Test makefiles that the Makefile does not include yet. A makefile
       that the Makefile already names is not read twice.
   * - ``MUTANT_MAKE_VARS``
     - empty
     - ``NAME=VALUE`` settings passed to every test run, such as a test's
       own selection of sequences
   * - ``SEED``
     - 1
     - Seed of the tests, as for ``make test``
   * - ``MUTANT_COUNT``
     - 30
     - Rows that ``make mutants-draw`` fills the table up to

One unit's share runs with ``make mutants MUTANT_UNITS=parse``, and one
row with ``make mutant-m08 MUTANT_UNITS=parse``. ``make mutants-record`` marks
the rows that the last run killed as ``killed`` in the table.

Outcomes
--------

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
     - Counts as caught
   * - killed
     - The test failed on the copy: an error, a failed assertion, a
       mismatch with the model or the testbench's cycle watchdog
     - yes
   * - survived
     - The test passed on the copy
     - no
   * - build error
     - The copy did not build, so no simulator ran
     - no
   * - time-out
     - The run was stopped after four times the baseline time plus five
       minutes of wall-clock time
     - no
   * - line gone
     - The old text is no longer in the file
     - no
   * - no baseline
     - The test does not pass on the unchanged sources, so the row was
       not run
     - no

A row whose old text has moved to another line is still run, on the line
that holds that text, and the summary gives the new line number. When
the text appears more than once, the copy nearest to the recorded line
is taken and the summary says so. If the text is gone, the row is
reported as ``line gone``.

The table
---------

Rows are drawn by ``dv/mutants/draw.py``, which the header of the table
describes. The script lists the eligible lines of the units' files
(``rtl/ard_UNIT.v`` and ``rtl/ard_UNIT_*.v``), splits them into control
and datapath lines, and shuffles each list with ``shuf``. The random
source of ``shuf`` is a fixed function of the seed, so the same RTL gives
the same draw. The RAM and FIFO wrappers and the top level belong to no
unit and are not drawn from.

A line is eligible when it holds logic that one of the operators below
can change. Comments, blank lines, preprocessor lines, declarations
without an assignment, parameters, loop headers and port connections
without an operator are not eligible. A line is control when it is, or
continues, an ``if`` condition or a ``case`` selector, or when it drives a
signal whose name has one of these parts: ``state``, ``st``, ``valid``,
``vld``, ``ready``, ``rdy``, ``en``, ``enable``, ``wen``, ``ren``,
``we``, ``re``, ``sel``, ``select``, ``take``, ``push``, ``pop``,
``grant``, ``accept``. The suffixes ``_reg`` and ``_next`` are ignored.

For each drawn line the script lists every fault that the operators can
make on it and picks one operator, then one place, by a hash of the seed
and the line. A fault is kept only if the file still parses with Verible
and the module's lint reports nothing new, and otherwise the next fault
of the line is tried. A line with no such fault is passed over.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - equality
     - ``==`` to ``!=`` and back
   * - relational
     - ``<`` to ``<=``, ``>`` to ``>=`` and back
   * - logical
     - ``&&`` to ``||`` and back
   * - bitwise
     - binary ``&`` to ``|``, ``|`` to ``&``, ``^`` to ``|``
   * - arithmetic
     - binary ``+`` to ``-`` and back
   * - negation
     - a unary ``!`` or ``~`` removed, or an ``if`` condition inverted
   * - ternary
     - the two arms of ``c ? a : b`` swapped
   * - constant
     - a literal plus one, modulo its width
   * - index
     - a constant bit index one lower, or one higher at bit 0
   * - drop-term
     - the right operand of ``&&``, ``||``, ``&`` or ``|`` removed
   * - stuck
     - the right-hand side of a one-bit assignment set to ``1'b0`` or
       ``1'b1``

The table is committed before any run. Later draws only add rows: run
``make mutants-draw MUTANT_COUNT=N`` to extend it to N rows, and the
script keeps every existing row and continues the shuffled order past
the lines already drawn. A row leaves the table only when it does not
build or its line is gone. If a draw leaves ``ard_parse``, ``ard_rfc`` or
``ard_ftab`` without a row, the script draws one line of that unit alone
and marks the row in its ``draw`` column.

Survivors
---------

When a row survives, find out why before you change anything. If the test
misses the fault, add a directed test that kills it, in the unit's own
testbench or in ``dv/mutants/tests``, and put its target in the row's
test column. If the fault cannot change any output, prove it with ``eqy``
(or ``mcy``) on the unit and write ``equivalent (eqy)`` and the reason in
the status column. A design is never weakened to make a fault visible.
At most two rows may be waived, each with ``waived:`` and the reason in
the status column.

Proofs
------

A row proved equivalent keeps its ``eqy`` configuration in
``dv/mutants/equiv/ID.eqy``, with ``@GOLD@`` and ``@GATE@`` standing for a
copy of the unchanged RTL and a copy with the row applied. Run every
proof with::

    make mutants-prove

The proofs are not part of ``make mutants``, which accepts a row whose
status says ``equivalent`` even though its test passes. The proof of m17
took about 14 minutes with two jobs.

Results
-------

The table below gives the outcome of each row with seed 1. The rows of
``ard_parse``, ``ard_slot``, ``ard_verdict``, ``ard_label``, ``ard_rfc``,
``ard_ovl`` and ``ard_ctl`` ran through ``make mutants`` as it stands,
and all 19 were killed or proved equivalent. The draw left ``ard_hash``
and ``ard_age`` without a row.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Operator
     - Caught by
     - How
   * - m02
     - slot
     - control
     - stuck
     - ``test-slotvd``
     - ``ard_slot`` checker, packet operation without a key
   * - m03
     - ctl
     - control
     - negation
     - ``test-ovlctl``
     - overlay slot read back wrong
   * - m04
     - rfc
     - control
     - logical
     - ``test-rfc``
     - ``ard_rfc`` checker, table acknowledge without a request
   * - m05
     - verdict
     - control
     - logical
     - ``test-slotvd``
     - per-rule counters wrong
   * - m06
     - ctl
     - control
     - relational
     - ``test-ovlctl``
     - statistics read refused with SLVERR
   * - m08
     - parse
     - control
     - negation
     - ``test-parse``
     - key mismatch on a first fragment
   * - m11
     - parse
     - control
     - stuck
     - ``test-parse``
     - ``ard_parse`` checker, key timing
   * - m13
     - ctl
     - control
     - negation
     - ``test-mutants_ctl_cmd``
     - argument word written without a write strobe
   * - m14
     - ctl
     - control
     - negation
     - ``test-ovlctl``
     - STATUS register read back wrong
   * - m17
     - label
     - data
     - constant
     - none, equivalent
     - proved with ``eqy`` (``equiv/m17.eqy``)
   * - m19
     - ctl
     - data
     - stuck
     - ``test-ovlctl``
     - STATUS register read back wrong after reset
   * - m20
     - ovl
     - data
     - drop-term
     - ``test-ovlctl``
     - classification mismatch
   * - m21
     - ctl
     - data
     - arithmetic
     - ``test-ovlctl``
     - the testbench's cycle watchdog
   * - m22
     - parse
     - data
     - ternary
     - ``test-parse``
     - key mismatch on an IPv6 fragment header
   * - m23
     - ctl
     - data
     - constant
     - ``test-ovlctl``
     - TBL_CMD write refused with SLVERR
   * - m24
     - rfc
     - data
     - relational
     - ``test-rfc``
     - host read past the count registers returned data
   * - m26
     - ctl
     - data
     - logical
     - ``test-mutants_ctl_cmd``
     - ICMPv6 insert on IPv4 accepted
   * - m28
     - verdict
     - data
     - constant
     - ``test-slotvd``
     - port statistics wrong
   * - m29
     - parse
     - data
     - constant
     - ``test-parse``
     - key mismatch on an IPv4 header

Two rows survived the unit tests and were dealt with as follows.

* m13 stages a command argument word whenever the write strobe is low,
  so the word named by the held write address takes the held data. The
  AXI4-Lite front end holds the last address and data between writes, and
  the overlay and control testbench sends address and data together, so
  it never sees the difference. ``dv/mutants/tests/tb_ctl_cmd.sv`` drives
  an argument address and data without the strobe and checks that the
  word keeps its value.
* m26 accepts an insert of any protocol and family when the ICMP type is
  128 or 129. The interface specification refuses ICMPv6 on IPv4 and ICMP
  on IPv6 with BAD_CMD, and the testbench tried neither with an echo
  type. The same directed test inserts both, and an ESP key with an echo
  type, and expects BAD_CMD with no flow operation.

m17 changes the reset value of ``out_bank_reg`` in every label search
level. The bank bit travels beside the valid bit, and every reader
(the RAM enables, the read bank and the next level's bank register)
takes it only with the valid bit set, which reset clears. ``eqy``
compares the flattened lane with its RAMs as black boxes and the bank
nets unmatched, and proves every partition equivalent.

The rows of ``ard_ftab`` and ``ard_state`` (m01, m07, m09, m10, m12,
m15, m16, m18, m27, m30, m31) were all killed by ``test-ftab-unit`` with
every sequence, in a run of ``make mutants MUTANT_UNITS="parse slot
verdict label rfc ovl ctl ftab state"`` over all 30 rows, which took
about 24 minutes on 8 cores. Each of these rows takes about five minutes,
so the two units are left out of the default ``MUTANT_UNITS`` and of the
CI command for now.

Row m25 (``ard_ftab_look``, ``age = now - ...``) left the table because
its line is gone from the RTL, and m31 was drawn in its place. No row is
waived.
