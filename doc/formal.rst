Formal proofs
=============

SymbiYosys proves, on small configurations of the units, the properties
that simulation is least likely to reach: that the flow table never holds a
key twice, sees every older write, keeps every entry until something
removes it and gives every result that a table applying the operations one
at a time would give, that every packet is classified under the bank of its
own epoch, that each port hands every beat out exactly L cycles after it
came in with the verdict written for its packet, that a generated frame
neither moves a forwarded beat nor starts inside a frame of the port, that
translation changes only the bytes its verdict names, and that a FIFO
neither loses, repeats nor reorders a word. Each proof has a harness in ``formal/``
that drives the unit's inputs freely within the limits the specification
sets.

Every proved property is also a concurrent assertion in a bound checker,
either the unit's own checker in ``rtl/sva/`` or a checker of the formal
flow in ``formal/sva/``. The proofs read the same checker files that the
simulation tests bind, so the property that is proved is the one that runs
in simulation.

Running the proofs
------------------

Run the proofs of CI with::

    make formal JOBS=3

Each proof runs in ``build/formal/NAME`` with its log in
``build/formal/NAME.log``, as many at once as ``JOBS`` allows. Each prints
one line with its result, the kind of proof, the engine, the wall time and
the processor time, and ``make formal`` ends with a summary. The target
fails unless every proof passed. A counterexample, an undecided proof, a
run past its time limit, a missing tool and a configuration that does not
build are all failures. Run one proof with ``make formal-NAME``.

``make formal-deep`` runs the deeper flow-table proofs, which are too long
for CI, and ``make formal-known`` runs the proofs that find a known fault of
the design, of which there is none on this revision. The flow-table proofs use the engine
smtbmc with Bitwuzla, the verdict port proofs smtbmc with Yices, and
``epoch``, ``fifo_flops`` and ``fifo_ram`` the PDR engine of ABC. Each
k-induction proof runs its base case and its induction step side by side,
in two processes.

The table gives the result of each proof with its wall time and processor
time in seconds, as sby reports them, measured with ``make
formal-run-NAME``, at most three proofs at once. The flow-table proofs ran
on this revision, and the others on an earlier commit with the same files
for their units. The machine was shared with a layout, syntheses and
simulation builds, which stretches the wall time far beyond the processor
time. The load on its 8 cores was 10 to 51 for the flow-table proofs of
``make formal``, 9 to 18 for those of ``make formal-deep``, 25 to 50 for
the other proofs and 11 to 15 for ``vxlate``. The row of ``ftab_keep``
is from a second run at a load of 6 to 9, because the first stopped at
its limit.

.. list-table::
   :header-rows: 1

   * - Name
     - Unit and size
     - Kind
     - Result, wall (processor) time
   * - ``ftab_seq``
     - ``ard_ftab`` with ``ard_state``, 1 table of 2 buckets by 2 ways
     - bounded, depth 17
     - pass, 3,092 s (646 s)
   * - ``ftab_keep``
     - the same
     - bounded, depth 18
     - pass, 569 s (583 s)
   * - ``ftab_forward``
     - the same
     - bounded, depth 14
     - pass, 3,134 s (659 s)
   * - ``vxlate``
     - ``ard_verdict_port``, free beats at the end of the line
     - unbounded, k-induction with k = 5
     - pass, 430 s (349 s)
   * - ``ftab_proxy_p2``
     - ``ftab_seq_proxy`` without its assumption
     - bounded, depth 16
     - pass, 1,337 s (418 s)
   * - ``ftab_codes``
     - ``ftab_seq_proxy`` with the unassigned action codes 5 to 7 as well
     - bounded, depth 15
     - pass, 1,106 s (344 s)
   * - ``ftab_epoch``
     - as ``ftab_seq``, 4 tables of 2 buckets by 2 ways
     - unbounded, k-induction with k = 7
     - pass, 330 s (114 s)
   * - ``ftab_reach``
     - as ``ftab_seq``
     - cover, depth 20
     - reached, 823 s (306 s)
   * - ``vmerge_reach``
     - as ``vxlate``
     - cover, depth 100
     - reached, 188 s (111 s)
   * - ``vring``
     - ``ard_verdict_port``, verdict ring of 128 entries
     - unbounded, k-induction with k = 2
     - pass, 338 s (105 s)
   * - ``vline``
     - ``ard_verdict_port``, L of 96, full beat width
     - unbounded, k-induction with k = 4
     - pass, 172 s (56 s)
   * - ``fifo_ram``
     - ``ard_fifo``, 8 words of 4 bits in the RAM wrapper
     - unbounded, PDR
     - pass, 124 s (23 s)
   * - ``fifo_flops``
     - ``ard_fifo``, 8 words of 4 bits in flops
     - unbounded, PDR
     - pass, 81 s (15 s)
   * - ``vmerge``
     - as ``vxlate``
     - unbounded, k-induction with k = 4
     - pass, 32 s (8 s)
   * - ``epoch``
     - ``ard_label`` and ``ard_rfc`` joined as in the top level
     - unbounded, PDR
     - pass, 22 s (4 s)
   * - ``ftab_forward_deep``
     - as ``ftab_seq`` (``make formal-deep``)
     - bounded, depth 15
     - pass, 1,523 s (834 s)
   * - ``ftab_forward7``
     - as ``ftab_seq``, no operations in cycles 6 to 8 (``make formal-deep``)
     - bounded, depth 17
     - pass, 525 s (426 s)
   * - ``ftab_seq7``
     - as ``ftab_seq``, no operations in cycles 5 to 8 (``make formal-deep``)
     - bounded, depth 20
     - pass, 442 s (364 s)
   * - ``ftab_seq_proxy``
     - as ``ftab_seq`` with a key, the PROXY action and free cookie results, no server's SYN+ACK one or two slots behind its cookie ACK (``make formal-deep``)
     - bounded, depth 19
     - pass, 2,446 s (1,599 s)
   * - ``ftab_reach_proxy``
     - as ``ftab_seq_proxy`` (``make formal-deep``)
     - cover, depth 18
     - reached, 331 s (226 s)
   * - ``ftab_forward_proxy``
     - as ``ftab_seq_proxy`` (``make formal-deep``)
     - bounded, depth 14
     - pass, 804 s (777 s)

The flow-table proofs stop at 60 minutes, ``vxlate`` at 30 minutes and
every other proof at 15 minutes, and a proof stopped that way fails.

CI runs ``make formal`` beside the tests and the mutant rows, with as many
jobs as the machine has cores, and the proofs are listed longest first so
that they start early. The 15 proofs of ``make formal`` need 3,741 s of
processor time in all, and the longest of them, ``ftab_forward``, needs
659 s, so each fits well inside the 35 minutes of CI when it has a core of
its own. On a machine loaded far past its cores that no longer holds.
At a load of 10 to 51, ``ftab_seq`` and ``ftab_forward`` took over 51
minutes and ``ftab_keep`` ran past its limit, as the known issues
describe. ``ftab_forward`` runs one step shorter in CI than
``ftab_forward_deep``, because that step costs more than the steps before
it. No run on an idle machine was made.

Flow table
----------

The harness ``formal/ftab_formal.sv`` uses only the ports and parameters
of ``ard_ftab``, which it sets to ``BUCKETS = 2`` and ``WAYS = 2``, the
smallest table the design allows. Each proof sets ``TABLES`` on its own, as
the table above gives. Three keys, which differ in their low port, each
get a free bucket in every table, held from reset, so keys collide in one
bucket and compete for its ways. Each key's family and protocol (TCP, UDP
or an ICMP echo) are free as well. The table compares keys only for
equality, so fixed addresses lose no case.

After the sweep that follows reset, every cycle may carry one operation
within the slot rotation: a packet of either direction on the two port
slots, and a scan of either bucket or a host insert, query, delete or flush
on the maintenance slot. Packets of one port therefore enter three cycles
apart, as the unit requires of its input, and the harness assumes that
spacing as well. A flush flips the mark and names a free rule, and
the next flush waits until a scan of every bucket has entered after it.
The classification, the policy inputs and every field of an operation that
the harness does not fix are free in every cycle. Time starts at a free
value and steps by one microsecond at most once in 8 cycles.

The update stage computes every result (hit or miss, state, verdict and
host status) and the entry it writes from its view of the candidate
buckets and the operation, using the flags and window checks that earlier
stages prepared. The first three properties below therefore give every operation
the results of a table that applies the operations one at a time. The
properties of ``ard_ftab_chk`` are read through the unit's own binding,
which follows the unit's RTL, so the harness itself needs no internal name.

All the flow-table proofs use this harness. ``ftab_forward`` proves the
first three rows below and ``a_one_writer``, ``ftab_keep`` proves the
uniqueness and keeping properties, ``ftab_seq`` proves the rows of the
sequential reference and ``ftab_epoch`` the policy row. They are split
because the table shadow that the forwarding check keeps costs most of
the run time. ``ftab_forward_deep`` runs ``ftab_forward`` one step
deeper. ``ftab_forward7`` and ``ftab_seq7`` prove the rows of
``ftab_forward`` and ``ftab_seq`` once more for operations 6 and 7
cycles apart. To finish within the time limit they keep a few cycles
between the two free of operations, which the harness parameters
``IDLE_FIRST`` and ``IDLE_COUNT`` set. ``ftab_reach`` is a cover run. It
shows that the harness reaches a packet hit whose result leaves in cycle
18, the last result that a proof compares, so a harness that forbids
operations cannot let the bounded proofs pass unnoticed.

With ``PROXY`` set, the harness applies a cookie key in a free cycle,
offers the actions DENY to PROXY and gives each operation a cookie result
within what the specification allows, as the known issues describe.
``ftab_seq_proxy`` proves the rows of the sequential reference with the SYN
proxy, ``ftab_proxy_p2`` and ``ftab_codes`` are variants of it,
``ftab_reach_proxy`` is its cover run, and ``ftab_forward_proxy`` proves the
rows of ``ftab_forward`` with the same harness.

The bounded proofs use one table instead of the 4 of the real unit, so that
they reach deeper in less time. Every table has its own copy of the same
read, forwarding and write-back logic, and an absent table reads as empty
and counts as full, so one table shows every forwarding path. With one
table a key that is held twice sits in the two ways of its one bucket,
where ``a_key_unique`` sees it as it would across tables. The choice of the
emptiest candidate among tables is left to the unit testbench. The small
configurations do not pass the directed smoke test, because some of its
cases expect room in a table that is absent. The proofs do not depend on
that, because they compare the table with its own contents and never with
an expected placement.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - The update stage sees the youngest older write to each of its
       buckets, or the RAM where none is in flight, so back-to-back and
       closely spaced operations on one bucket act as if applied one at a
       time
     - ``a_view_current`` in ``ard_ftab_chk``
   * - The live flags of the update stage, and its key flags for an
       operation that carries a key, match the buckets it sees
     - ``a_flags_current`` in ``ard_ftab_chk``
   * - The TCP window checks and window values that earlier stages prepared
       match those of the entry the update stage really hits
     - ``a_checks_current``, ``a_own_values`` in ``ard_ftab_chk``
   * - After every write the key of the operation is live at most once
       among its candidate buckets, which are the only places it can be
       held
     - ``a_key_unique`` in ``ard_ftab_chk``
   * - No operation writes during the sweep after reset
     - ``a_one_writer`` in ``ard_ftab_chk``
   * - Every operation decides with the policy-valid bit and generation of
       the epoch stamped on it, as they were when it entered
     - ``a_own_epoch`` in ``ard_ftab_chk``
   * - A query of a key that a host insert placed returns it with the
       inserted state, rule and timeout, unless a delete, an insert or a
       packet of the key or a flush came in between
     - ``a_keep_found`` in ``ard_ftab_keep_chk``
   * - Every verdict of a packet (forward bit, reason, rule, state, port
       and sequence number) is that of a table that applies the
       operations one at a time
     - ``a_seq_verdict`` in ``ard_ftab_seq_chk``
   * - Every host result (status, state, age, rule and timeout) is that
       of the same table
     - ``a_seq_host`` in ``ard_ftab_seq_chk``
   * - The exception, collision, out-of-state, insert and remove
       increments, scans included, are those of the same table
     - ``a_seq_stats`` in ``ard_ftab_seq_chk``

The keeping property (``a_keep_found``) is the one against loss. An entry
may leave or change only by the operations that the specification lists:
expiry, an RST or FIN close and a failed revalidation (the last three by a
packet of the key), a host delete, a host insert of the key, which rewrites
it, and a flush. The checker drops a query that comes after the entry's
timeout, and every other operation, including inserts, packets and scans of
colliding keys, must leave the entry in place.

The checker ``ard_ftab_seq_chk`` is the sequential reference. It holds
its own table of entries with both TCP window records and applies each
operation to it when the operation's result leaves the unit, 8 cycles
after it entered, so it applies them in order and with no forwarding.
It predicts hit or miss, placement and a full candidate set, expiry,
flush, the scanner's reclaim and rewrites, revalidation, host commands
and the TCP, UDP and ICMP states. The forward bit of a no-policy or
collision verdict is not compared, because the unit reads those two
settings in its update stage, 5 cycles after the operation enters, while
the harness changes them freely.

The flow-table proofs other than ``ftab_epoch`` are bounded. The test
plan gives their depths and the operations and forwarding distances that
those depths reach, in its section on formal proofs. ``ftab_epoch`` is unbounded,
because its property depends only on the 5 stages between the entry and
the update stage, so an induction of 7 steps closes it.

To keep the runs short the harness narrows some wide numbers. The timeout
registers keep their low 4 bits, because time moves by at most two
microseconds within the depth, so larger timeouts behave alike. Host
timeouts lie between 992 and 1,007, around the lowest valid value of
1,000. The TCP sequence, acknowledgment, window and length fields keep 4
bits, so sequence wrap is not covered. The proofs leave out reset after
the first cycle and changes of the timeout registers while operations
are in flight. The collision action is covered, because the two other
keys can fill the one bucket of a key. The unit testbench checks what
the proofs leave out against the reference model.

Epoch
-----

The harness ``formal/epoch_formal.sv`` joins ``ard_label`` and ``ard_rfc``
as the top level does, with free operations, a free epoch on every
operation (so a commit can fall between any two slots), a free table port
and free resets. The RAM wrapper is replaced by ``formal/ram_free.sv``,
whose read data is free in every cycle, because the property concerns which
bank is read and not what it holds. The checkers ``ard_label_epoch_chk`` and
``ard_rfc_epoch_chk`` keep the packets and their epochs of the last cycles.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - Each of the 8 label levels and 6 RFC tables reads exactly in the
       cycle that the packet's place in the pipeline gives, and only the
       bank of the packet's epoch
     - ``a_label_bank_read``, ``a_rfc_bank_read``
   * - The data returned one cycle later is taken from that bank
     - ``a_label_bank_data``, ``a_rfc_bank_data``

Together these show that every table a packet reads in classification
belongs to the epoch stamped in its slot, across a commit at any cycle. The
overlay holds no banked state. The flow table reads the policy state of a
packet (``policy_valid`` and ``policy_gen``) by the epoch field of its own
operation, which ``ftab_epoch`` proves.

Delay line and verdict ring
---------------------------

The verdict port reads its delay line and its verdict ring
``ARD_VP_LEAD`` (4) cycles before a beat leaves. The beat read from the
line is registered, its first beat looks up the verdict, and three more
stages select and rewrite the translated bytes and merge generated frames
into the output register. Every proof of the port drives all its inputs
freely, including the descriptors, a free frame source (a frame may be
offered in every cycle, with any length, beats and data) and the link
meter's rate and slack.

One harness, ``formal/vport_formal.sv``, serves the five runs of the port,
which are the tasks of ``formal/vport.sby``. Its parameter ``CHECK``
(``line``, ``ring``, ``merge`` or ``xlate``) chooses the checker and the
helper assertions of the proof, and every other part of the harness is
shared.

The line proof drives ``ard_verdict_port`` with free beats, verdicts,
frames and resets. The checker
``ard_verdict_line_chk`` follows one input cycle, with or without a beat,
chosen freely, to the cycle L later. The unit has no parameter for its
width or for L, so the proof runs at the real L of 96 and the full 512-bit
beat. The harness writes every verdict with XLATE clear, because a
translated beat changes by design. The translation proof below covers
those beats from the end of the line on, and the line itself never reads
the verdict.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - A cycle with a beat gives a beat exactly L cycles later, and a cycle
       without one gives none
     - ``a_line_valid``
   * - The beat leaves with its data, keep, last and user unchanged, so no
       generated beat takes its place
     - ``a_line_beat``
   * - Nothing leaves in the first L cycles after reset
     - ``a_line_quiet``

Since every input cycle leaves exactly L cycles later, beats keep their
order and none is lost or repeated. The induction uses helper assertions in
the harness that tie the tracked cycle to its word in the delay-line RAM
and to each stage behind it, and that keep the rewrite idle.

The ring proof covers the verdict side. The delay
line is covered by the proof above, so its read data is cut to free values
here and its RAM drops out. The checker ``ard_verdict_ring_chk`` follows
one sequence number, chosen freely, and records the last verdict or
overrun written for it since its last lookup.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - A first beat looks up the whole verdict word written for its
       sequence number before its lookup, or an overrun when none was
       written
     - ``a_ring_lookup``
   * - The first beat leaves ``ARD_VP_LEAD`` cycles after its lookup with
       that verdict
     - ``a_ring_verdict``
   * - First beats leave with sequence numbers 0, 1, 2 and so on, in order
     - ``a_ring_order``

The lookup is made L - 4 cycles after the first beat entered, so a verdict
written up to L - 5 cycles after the first beat entered is the one it
leaves with. That every verdict arrives within this window follows from
the latency budget of the pipeline, which the top-level tests measure.

Output merge and translation
----------------------------

Both proofs cut the delay line's read data and the ring word to free
values, so the beats at the end of the line and the verdict of each packet
are free. The two proofs above show that the real line and ring give those
beats and verdicts. The checkers are bound to every ``ard_verdict_port``
in simulation from ``rtl/sva/``.

The merge proof checks the output merge with the checker ``ard_verdict_merge_chk``. A beat at the output that did not come
from the delay line is a generated beat.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - A delay-line beat is sent exactly when its verdict forwards it, and
       never in the cycle of a generated beat
     - ``a_line_leaves``
   * - A generated beat is sent, with ``tuser`` low
     - ``a_gen_sent``
   * - No generated beat leaves while a delay-line frame of the port,
       forwarded or dropped, is open
     - ``a_gen_outside``
   * - A generated frame leaves whole, in consecutive cycles, so no
       delay-line beat leaves inside it
     - ``a_gen_whole``

Together with ``vline``, which runs with the same free frame source, these
show that a generated beat never moves or replaces a forwarded beat and
never starts inside a frame of the port. The link meter's limit on a
start is not proved. The unit checker ``ard_verdict_chk`` checks it in
simulation.

The translation proof checks the rewrite with the checker ``ard_verdict_xlate_chk``. The checker frames the beats read from
the delay line on its own, numbers the bytes of each packet from its first
beat and keeps the verdict looked up at that beat. For every beat it
builds the expected beat, which differs from the beat read only when the
verdict has FWD and XLATE set, and then only in the 4 bytes of the
sequence or acknowledgment field (XSEL) at XOFF + 4 or XOFF + 8, which
take XVAL in network order, and the 2 checksum bytes at XOFF + 16, which
take XCSUM.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - Every sent beat of the delay line leaves ``ARD_VP_LEAD`` cycles
       after it was read, with exactly the expected data, keep, last and
       user
     - ``a_xlate_beat``

``vmerge_reach`` is a cover run of the merge harness. It reaches a
generated frame of two beats and a generated beat in the cycle after the
last beat of a forwarded frame, 99 cycles after reset, so the merge proof
does not pass only because the harness never offers a frame or never warms
the line.

Both proofs use helper assertions in their harness. ``vmerge`` ties the
checker's open frames to the port's merge state, and ``vxlate`` ties the
checker's framing, byte numbering and verdict to those of the lookup
stage. ``vxlate`` needs k = 5, one step more than the stages from the
read to the output, and spends nearly all its time in the induction
step.

FIFO
----

The harness ``formal/fifo_formal.sv`` drives ``ard_fifo`` freely, with
pushes, pops, data and resets in any cycle. It runs once with the words in
flops and once through the RAM wrapper (``FLOP_MAX_BITS = 0``). The checker
``ard_fifo_track_chk`` follows one pushed word, chosen freely, by its
position. A word lost, repeated or reordered ahead of it moves it, so the
word at the head when its turn comes is the wrong one.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - The tracked word leaves unchanged, after exactly the words pushed
       before it
     - ``a_track_data``
   * - The tracked word stays in the FIFO until it leaves
     - ``a_track_held``
   * - The count never exceeds the depth, ready is low when full and valid
       is low when empty
     - ``a_count_bound``, ``a_full_refuses``, ``a_empty_quiet``
   * - A stored word is shown at the output within one cycle
     - ``a_head_shown``

Simulation
----------

The checkers of ``formal/sva/`` are bound by the ``*_bind.sv`` files next to
them, and the merge and translation checkers by theirs in ``rtl/sva/``. Each set runs in one four-state test, which ``make test`` runs.

.. list-table::
   :header-rows: 1

   * - Checkers
     - Test
     - Binding
   * - ``ard_fifo_track_chk``
     - ``formal_fifo_4state`` (the primitives testbench)
     - every ``ard_fifo``, following the next word pushed once the last
       one has left
   * - ``ard_verdict_line_chk``, ``ard_verdict_ring_chk``,
       ``ard_verdict_merge_chk``, ``ard_verdict_xlate_chk``
     - ``formal_verdict_4state`` (the slot and verdict testbench)
     - every ``ard_verdict_port``, the ring checker following sequence
       number 3
   * - ``ard_verdict_merge_chk``, ``ard_verdict_xlate_chk``
     - ``formal_vdgen_4state`` (the generated-frame testbench with its
       stand-in frame builder, which translates packets)
     - every ``ard_verdict_port``
   * - ``ard_ftab_keep_chk``, ``ard_ftab_seq_chk``
     - ``formal_ftab_4state`` (the flow-table testbench, ``host``
       sequence, which inserts and queries keys)
     - ``ard_ftab``, following the first host insert and every later one
       once the last is spoiled, and the sequential reference on
       ``ard_ftab`` at its full size
   * - ``ard_label_epoch_chk``, ``ard_rfc_epoch_chk``
     - ``formal_top_4state`` (the top-level ``smoke`` test)
     - ``ard_label`` and ``ard_rfc``

The line checker is left out of ``formal_vdgen_4state``, because the
translated beats of that test change on their way by design.

The unit checker ``ard_ftab_chk`` runs in every flow-table test already.
