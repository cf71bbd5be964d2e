Mutation testing
================

The mutation flow checks that the tests catch faults in the RTL. Each row
of ``dv/mutants/mutants.tsv`` is a deliberate test bug: one line of the
RTL, its old and new text, and the test that must catch the change. The
flow applies a row to a copy of the sources in the build folder and runs
the row's test there. The shipped RTL never holds a fault, and no switch
in the design turns one on.

The main draw holds 30 rows across the units, half in control logic and
half in the datapath. Parts of the design that came later (the cookie
unit, the frame builder, the output merge and link meter, and the proxy
rows of ``ard_state``) get four rows each from a draw of their own. Every
row must be killed by its test or proved equivalent, and at most two rows
of the whole table may be waived, each with its reason.

Running the flow
----------------

Run every row of the table with::

    make mutants

The flow copies the sources once for every row into
``build/mutants/ID/tree``, changes the one line there and runs the row's
test with ``make``. It also runs each test named in the table on the
unchanged sources, as ``make test`` does, and the rows do not wait for
those runs. Each copy is one job of the calling make, with a build of one
job, so ``JOBS`` sets how many copies run at once. At the end the flow
prints one line per row and fails unless every row is killed, proved
equivalent or waived, and it counts a row as killed only where its test
passed on the unchanged sources. The summary is also written to
``build/mutants/summary.tsv``, and the log of each run stays in
``build/mutants/ID/tree/run.log``. The build folder of each copy is
removed once its run is over, to bound the disk use. One row runs, with
its test on the unchanged sources and the summary, with ``make mutants
MUTANT_SELECT=m08``.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``MUTANT_UNITS``
     - ``all``
     - Units whose rows run, such as ``parse`` or ``"ftab state"``
   * - ``MUTANT_SELECT``
     - empty
     - Rows that run, by id (``"m41 m42"``), within ``MUTANT_UNITS``;
       every row when empty
   * - ``MUTANT_BUILD_JOBS``
     - 1
     - Jobs of the make and the simulator build in each copy
   * - ``MUTANT_CXXFLAGS``
     - ``-O0``
     - C++ flags of the simulator builds in the copies
   * - ``MUTANT_OPTIMIZED``
     - ``test-label``
     - Tests whose copies keep their own C++ flags
   * - ``SEED``
     - 1
     - Seed of the tests, as for ``make test``
   * - ``MUTANT_COUNT``
     - 30
     - Rows that ``make mutants-draw`` fills the main draw up to
   * - ``MUTANT_PARTS``
     - empty
     - Parts that ``make mutants-draw`` fills to their own rows, every
       part when empty
   * - ``MUTANT_PROOF_JOBS``
     - 2
     - Jobs of each proof of ``make mutants-prove``

The copies are built without C++ optimization, because a simulator build
takes far longer than the run that follows it. The label test keeps its
optimization, since its runs take several minutes without it. The rows
of ``ard_ftab`` and ``ard_state``, the proxy rows among them, run against
``test-ftab-quick``, which runs the flow-table unit testbench with the
sequences ``basic``, ``adjacent``, ``bucket``, ``wrap``, ``host`` and
``short`` from a build without optimization. Rows m07, m09, m10 and m51
are killed only by ``short``, so the quick test must keep it.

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
     - The run was stopped after 20 minutes of wall-clock time
     - no
   * - line gone
     - The old text is no longer in the file
     - no
   * - no baseline
     - The test does not pass on the unchanged sources, so the row's
       outcome does not count
     - no
   * - not run
     - The row is proved equivalent or waived, so its test is not run
     - yes, by its status

A row is applied on the line that holds its old text. When the text has
moved, or appears more than once, the copy nearest the recorded line is
taken and the summary says so. The line column must name the line of the
current RTL, so that such a row keeps its place. Rows m09, m19, m34, m38
and m42 name one of several copies of their text.

Drawing rows
------------

``make mutants-draw`` runs ``dv/mutants/draw.py``, which lists the
eligible lines of each unit's files (``rtl/ard_UNIT.v`` and
``rtl/ard_UNIT_*.v``), splits them into control and datapath lines and
shuffles each list with ``shuf``, whose random source is a fixed function
of the seed ``ardabil-mutants-1``. The RAM and FIFO wrappers and the top
level belong to no unit and are not drawn from.

A line is eligible when it holds logic that one of the operators below
can change. Comments, blank lines, preprocessor lines, declarations
without an assignment, parameters, loop headers, module headers and
instances with their port connections are not eligible. A line is
control when it is, or continues, an ``if`` condition or a ``case``
selector, or when it drives a signal whose name has one of these parts:
``state``, ``st``, ``valid``, ``vld``, ``ready``, ``rdy``, ``en``,
``enable``, ``wen``, ``ren``, ``we``, ``re``, ``sel``, ``select``,
``take``, ``push``, ``pop``, ``grant``, ``accept``. The suffixes ``_reg``
and ``_next`` are ignored. By that rule ``init_state`` (m33, the hash
state of the cookie unit) and the ``st_`` statistics pulses (m48) count as
control.

For each drawn line the script lists every fault that the operators can
make on it and picks one operator, then one place, by a hash of the seed
and the line. A fault is kept only if Verilator's lint of the module
with ``rtl/ard_top.f`` reports nothing new, and otherwise the next fault
of the line is tried.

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
     - the right operand of ``&&``, ``||``, ``&`` or ``|`` removed, where
       it is one name, with or without a bit select
   * - stuck
     - the right-hand side of a one-bit assignment set to ``1'b0`` or
       ``1'b1``

The table is committed before any run, and later draws only add rows.
Run ``make mutants-draw MUTANT_COUNT=N`` to extend the main draw to N
rows. The script appends rows to the table, leaves the existing ones as
they are, and skips every line whose text a row already holds. If the
table leaves ``ard_parse``, ``ard_rfc`` or ``ard_ftab`` without a row,
the script draws one line of that unit alone and marks the row in its
``draw`` column. A row leaves the table only when it does not build or
its line is gone, and the gaps in the ids are such rows. A draw at the
committed seed and count adds nothing to the table. The script finds
2,562 eligible lines in the current RTL (774 control and 1,788 datapath).

Parts
~~~~~

A part is a set of lines that the script fills to its own number of rows,
half of them control lines, whatever the main draw holds. Its lines are
shuffled with the same seed and get their faults from the same operators.
The rows of a part carry ``part NAME`` in their ``draw`` column and the
part's test in their test column. Run ``make mutants-draw
MUTANT_PARTS=NAME`` to fill one part.

.. list-table::
   :header-rows: 1

   * - Part
     - Unit
     - Lines
     - Rows
     - Test
   * - cookie
     - cookie
     - ``rtl/ard_cookie*.v``
     - 4
     - ``test-cookie``
   * - resp
     - resp
     - ``rtl/ard_resp*.v``
     - 4
     - ``test-resp``
   * - merge
     - verdict
     - ``rtl/ard_verdict_gen.v``, and the lines of ``rtl/ard_verdict_port.v``
       that name the generated frames, the link meter, the free-line
       tests or the open-frame register
     - 4
     - ``test-vdgen``
   * - proxy
     - state
     - The lines of ``rtl/ard_state.v`` that name the PROXY action, the
       PXY bit, the cookie, the resend, the descriptor, the translation or
       the proxy statistics
     - 4
     - ``test-ftab-quick``

The proxy rows were drawn against ``test-ftab_smoke_full``. They name
``test-ftab-quick`` since it killed all four in a run in which each took
about half the time of the smoke test (118 s to 127 s against 261 s to
268 s, one copy at a time on a loaded machine).

Survivors
---------

When a row survives, find out why before you change anything. If the test
misses the fault, add a directed test that kills it, in the unit's own
testbench or in ``dv/mutants/tests``, and put its target in the row's
test column once that test has killed the row in a run. If the fault
cannot change any output, prove it with ``eqy`` (or ``mcy``) on the unit
and write ``equivalent (eqy)`` and the reason in the status column. A
design is never weakened to make a fault visible. At most two rows may be
waived, each with ``waived:`` and the reason in the status column.

A row proved equivalent keeps its ``eqy`` configuration in
``dv/mutants/equiv/ID.eqy``, with ``@GOLD@`` and ``@GATE@`` standing for a
copy of the unchanged RTL and a copy with the row applied. Run every
proof with::

    make mutants-prove

The proofs are not part of ``make mutants``.

Two rows survived the unit tests and got directed tests in
``dv/mutants/tests/tb_ctl_cmd.sv`` (``test-mutants_ctl_cmd``), and one
that a unit test caught only at its watchdog got one in
``dv/mutants/tests/tb_ctl_tbl.sv`` (``test-mutants_ctl_tbl``):

* m13 stages a command argument word whenever the write strobe is low.
  The AXI4-Lite front end holds the last address and data between writes,
  and the overlay and control testbench sends address and data together,
  so it never sees the difference. The directed test drives an argument
  address and data without the strobe and checks that the word keeps its
  value.
* m26 accepts an insert of any protocol and family when the ICMP type is
  128 or 129. The interface specification refuses ICMPv6 on IPv4 and ICMP
  on IPv6 with BAD_CMD. The directed test inserts both, and an ESP key
  with an echo type, and expects BAD_CMD with no flow operation.
* m21 counts the entries left in a table-window fill up instead of down,
  so a fill never ends. ``test-ovlctl`` caught it only at its watchdog
  after 400,000 cycles (936 s on a loaded machine, where its passing run
  ends after 9,537 cycles). The directed test fills five entries of a
  phase-0 table and expects the window idle after exactly those writes,
  and it killed the row in 6 s.

One row survived the unit tests and got a top-level test:

* m47 lowers the start limit of the link meter by 1/256 byte. A frame is
  then refused while the meter stands exactly 1/256 byte below
  LINK_SLACK, and it starts once the meter drains, or never while
  LINK_RATE is 0. ``test-tb_link_meter`` holds the meter at each value
  from 2 above to 2 below the limit with LINK_RATE at 0, and expects the
  queued cookie to start within the interface specification's bound of
  seven cycles whenever the meter is below the limit.

One row is waived:

* m17 changes the reset value of ``out_bank_reg`` in every label search
  level. The bank bit travels beside the valid bit, and every reader
  takes it only with the valid bit set, which reset clears. ``eqy``
  compares the flattened lane with its RAMs as black boxes and the bank
  nets unmatched, and it leaves 3 of 128 partitions (``node_next`` of
  levels 2 to 4) unproved since the boundary compares were split into
  32-bit chunks, so ``make mutants-prove`` fails on it.

Results
-------

``make mutants JOBS=2`` ran every row of the table at seed 1 and killed
all 44 rows that are not waived, in 75 minutes of wall-clock time on a
shared 8-core machine at a load of about 30, with the copies at a lower
priority. In that run m21 still named ``test-ovlctl``, and the proxy rows
already named ``test-ftab-quick``. ``make mutants MUTANT_SELECT=m21`` then
killed m21 with ``test-mutants_ctl_tbl``. m23 named ``test-ovlctl`` in
that run too, which killed it in 101 s, and ``test-mutants_ctl_tbl``
killed it in 36 s and 6 s in two runs, so CI runs it there. The control
unit has since taken the build's table, overlay and counter sizes. The
rows whose tests read it (m03, m06, m13, m14, m19, m20, m21, m23, m26, m32
and m43) were run again on this revision with ``MUTANT_SELECT``, and all
were killed, in 10 s to 67 s each. No other row's test reads the files
that changed. m47, waived in that run, was then run alone against
``test-tb_link_meter``, which killed it in 622 s. The status column of the table holds the outcome of the last
run of each row, and the table below says how each row was caught.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Operator
     - Test
     - How it was caught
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
   * - m07
     - ftab
     - control
     - negation
     - ``test-ftab-quick``
     - verdict reason differs from the model in sequence ``short``
   * - m08
     - parse
     - control
     - negation
     - ``test-parse``
     - key mismatch on a first fragment
   * - m09
     - state
     - control
     - stuck
     - ``test-ftab-quick``
     - lone SYN under a create rule dropped as out of state
   * - m10
     - state
     - control
     - ternary
     - ``test-ftab-quick``
     - verdict state differs from the model in sequence ``short``
   * - m11
     - parse
     - control
     - stuck
     - ``test-parse``
     - ``ard_parse`` checker, key timing
   * - m12
     - state
     - control
     - stuck
     - ``test-ftab-quick``
     - REMOVE statistic differs from the model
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
   * - m16
     - ftab
     - data
     - constant
     - ``test-ftab-quick``
     - testbench assertion, ``init_done`` high in reset
   * - m17
     - label
     - data
     - constant
     - ``test-label``
     - waived, reset value never read
   * - m18
     - state
     - data
     - equality
     - ``test-ftab-quick``
     - allowed packet dropped as denied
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
     - ``test-mutants_ctl_tbl``
     - table window still busy after the filled entries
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
     - ``test-mutants_ctl_tbl``
     - table window idle with none of the filled entries written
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
   * - m27
     - state
     - data
     - stuck
     - ``test-ftab-quick``
     - host delete left the entry in place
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
   * - m32
     - ctl
     - data
     - constant
     - ``test-ovlctl``
     - ``ard_ctl`` checker, AWREADY while a write address is open
   * - m33
     - cookie
     - control
     - bitwise
     - ``test-cookie``
     - cookie of a lone SYN differs from the model
   * - m34
     - cookie
     - control
     - negation
     - ``test-cookie``
     - no result where the model gives one
   * - m35
     - cookie
     - data
     - constant
     - ``test-cookie``
     - cookie of a lone SYN differs from the model
   * - m36
     - cookie
     - data
     - stuck
     - ``test-cookie``
     - key-present bit of the result differs from the model
   * - m37
     - resp
     - control
     - stuck
     - ``test-resp``
     - ``ard_resp`` checker, frame built with no request five cycles
       earlier
   * - m38
     - resp
     - control
     - negation
     - ``test-resp``
     - ``ard_resp`` checker, ready offered after a reset cycle
   * - m39
     - resp
     - data
     - ternary
     - ``test-resp``
     - TCP checksum fails the testbench's C check
   * - m40
     - resp
     - data
     - arithmetic
     - ``test-resp``
     - frame length disagrees with the IP length in the C check
   * - m41
     - ftab
     - control
     - bitwise
     - ``test-ftab-quick``
     - ``ard_ftab`` checker, a write during the init sweep
   * - m42
     - state
     - control
     - negation
     - ``test-ftab-quick``
     - verdict differs from the model
   * - m43
     - ctl
     - data
     - constant
     - ``test-ovlctl``
     - STATUS read back wrong after the first commit
   * - m44
     - verdict
     - control
     - negation
     - ``test-vdgen``
     - generated frame differs from the one queued
   * - m46
     - verdict
     - data
     - ternary
     - ``test-vdgen``
     - ``ard_verdict`` checker, generated frame starts with no meter room
   * - m47
     - verdict
     - data
     - constant
     - ``test-tb_link_meter``
     - cookie waits past the bound with the meter 1/256 byte below LINK_SLACK
   * - m48
     - state
     - control
     - stuck
     - ``test-ftab-quick``
     - statistic PX_RST_SENT differs from the model in sequence ``basic``
   * - m49
     - state
     - control
     - logical
     - ``test-ftab-quick``
     - ACK of an open flow dropped with reason COOKIE in sequence ``basic``
   * - m50
     - state
     - data
     - stuck
     - ``test-ftab-quick``
     - statistic WS_MISMATCH differs from the model in sequence ``basic``
   * - m51
     - state
     - data
     - ternary
     - ``test-ftab-quick``
     - verdict and descriptor differ from the model in sequence ``short``
   * - m52
     - verdict
     - control
     - negation
     - ``test-vdgen``
     - generated frame differs from the one queued
