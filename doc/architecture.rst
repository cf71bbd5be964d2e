Ardabil-SPC architecture
========================

Ardabil-SPC classifies the traffic of two 100GbE directions in one
pipeline clocked at 450 MHz. Every beat that enters a port is written
into that port's delay line as it arrives, and in parallel the packet's
headers are parsed into a key. The key waits in a short FIFO for its
port's slot, passes through classification and the flow table at one
operation per cycle, and leaves a verdict in a ring. When the packet's
first beat reaches the end of the delay line, exactly L = 96 cycles after
it entered, the verdict is read and the whole packet is forwarded or
dropped. Nothing on the packet path waits for the host, the tables or
the other port, so a forwarded packet always takes L cycles.

The behaviour at the ports and registers is specified in the interface
specification. This document describes how the block is built.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Storage
   * - ``ard_parse`` (one per port)
     - Ethernet with up to two VLAN tags, IPv4, IPv6 with up to four
       extension headers, TCP with the window-scale and MSS options, its
       checksum and header offset, UDP, ICMP and ICMPv6, exception
       classes; one key exactly D = 16 cycles after the first beat
     - flops
   * - ``ard_slot``
     - Slot rotation (port 0, port 1, maintenance), 8-deep key FIFO per
       port, overrun drops, stamps, choice of host command or scanner step
     - flops
   * - ``ard_label``
     - Source and destination lanes, four-level 9-way search per lane
     - 16 node RAMs (4 levels, 2 lanes, 2 banks)
   * - ``ard_rfc``
     - RFC phases 0 to 3 and the per-bank class counts
     - 12 table RAMs (6 tables, 2 banks)
   * - ``ard_ovl``
     - 256 overlay rules, bit-vector match, minimum tree, merge with the
       RFC result
     - flops
   * - ``ard_hash``
     - Canonical key, side, CRC-32 and CRC-32C, four bucket indices
     - none
   * - ``ard_cookie``
     - SipHash-2-4 cookies of the SYN proxy, two key slots, one operation
       per cycle
     - flops
   * - ``ard_ftab``
     - Four 1K-bucket by 8-way tables, read-modify-write pipeline with
       pending-write forwarding, placement, scanner steps, host commands
     - four 1R1W bucket RAMs
   * - ``ard_state``
     - Verdict order, TCP machine with window checks, UDP and ICMP
       pseudo-states, inside the flow-table update stage
     - none
   * - ``ard_age``
     - 1 us tick, time, scanner index, flush and revalidation bookkeeping
     - flops
   * - ``ard_verdict``
     - Delay lines, verdict rings, per-rule counters, log records and
       log FIFO
     - 1R1W RAMs
   * - ``ard_resp`` (two, inside ``ard_verdict``)
     - Frames that the SYN proxy generates, built from a response
       descriptor and the trigger's Ethernet header
     - flops
   * - ``ard_ctl``
     - AXI4-Lite slave, registers, table window, overlay staging, command
       and completion FIFOs, commit sequencing, statistics, interrupts
     - flops, small FIFOs

Every RAM is an instance of ``ard_ram_1rw`` or ``ard_ram_1r1w``, and
every FIFO of ``ard_fifo``. The wrappers hold a behavioural model for
simulation, and arrays over 4,096 bits map to the ASAP7 fakeram (1RW)
and fakeregfile (1R1W) macros for synthesis.

Pipeline
--------

``ard_slot`` issues one operation per cycle: a port 0 key, a port 1 key
or a maintenance operation, in a fixed rotation. The operation carries
its stamps (bank epoch, microsecond time, flush mark and rule) down the
whole pipeline, so every stage of every operation sees one consistent
state. Every unit has a fixed latency counted from the slot cycle.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles after the slot
   * - Labels valid (``ard_label``)
     - 14
   * - RFC result (``ard_rfc``, phases 0 and 1 in parallel with the labels)
     - 22
   * - Merged classification (``ard_ovl``) and hashed operation (``ard_hash``)
     - 24
   * - Cookie of the SYN proxy (``ard_cookie``), and the flow table's first stage
     - 34
   * - Verdict written to the ring, response descriptor written (``ard_ftab`` with ``ard_state``)
     - 44

The table RAMs are single-port per bank. Packets of a bank occupy its
RAMs in at most two cycles of three, and the host window uses the free
cycles, so a RAM never sees two accesses in one cycle.

Latency budget
--------------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles after the first beat
   * - Parse to key (D)
     - 16
   * - Key FIFO wait, 8 deep, one slot in three
     - up to 26
   * - Slot to verdict in the ring
     - 44
   * - Ring write
     - 1
   * - Ring and delay line read ahead of the output, for the translation
       and the output merge
     - 4
   * - Total at worst
     - 91, against L = 96

The verdict ring is indexed by the per-port packet sequence number and
holds 128 entries, more than the packets that can start within L cycles.
A bound checker asserts that the ring entry has been written before the
packet's first beat leaves.

Labels
------

Each address lane of ``ard_label`` is a complete tree of 9-way nodes
over the 129-bit address line, in four levels of 1, 9, 81 and 729 nodes.
A node holds eight sorted 129-bit boundaries, the line is compared with
all eight at once, and the number of boundaries at or below it picks one
of nine children (node x 9 + branch). The 729 level-4 nodes carry 6,561
leaves. Because 2,048 prefixes split the line into at most 4,097
intervals, any 2,048 prefixes fit, and a lane takes 924,972 bits per
bank whatever the prefixes are.

The requirements name a four-stage multibit trie. Its four strides must
add up to 129 bits, so at least one is 33 bits or more and its nodes
hold 2^33 entries each. ``make model-label-sizes`` sizes both structures
for the prefix sets of the label tests. It draws the four sets of every
mode of ``label_model`` at seed 1 (2,048 prefixes each, with the same
generator and seeds), compiles them and measures the node images. For
every set it also finds the four strides that give the trie the fewest
entries (controlled prefix expansion over the nodes that the set
creates). A trie entry is counted as 12 bits ({uncovered, label}) with
no child pointer, so the trie figures are lower bounds.

.. list-table:: Label structure sizes (``make model-label-sizes``, seed 1, four sets per mode)
   :header-rows: 1

   * - Mode
     - Best trie strides
     - Trie entries
     - Trie memory
     - Intervals
     - Level-4 nodes needed
   * - ``v4``
     - 17-8-8-96
     - 515,840 to 544,512
     - 6.2 to 6.5 Mbit
     - 3,468 to 3,519
     - 386 to 391
   * - ``v6``
     - 39-30-30-30
     - 2,536,178,188,288 to 2,623,151,276,032
     - 30,434 to 31,478 Gbit
     - 3,648 to 3,675
     - 406 to 409
   * - ``mixed``
     - 39-30-30-30
     - 1,579,474,223,104 to 1,678,258,470,912
     - 18,954 to 20,139 Gbit
     - 3,601 to 3,626
     - 401 to 403
   * - ``nested``
     - 37-31-31-30, 36-32-31-30, 36-31-31-31
     - 357,556,027,392 to 421,980,536,832
     - 4,291 to 5,064 Gbit
     - 3,011 to 3,127
     - 335 to 348
   * - ``disjoint``
     - 29-18-18-64
     - 1,062,207,488 to 1,082,654,720
     - 13 Gbit
     - 4,097
     - 456
   * - ``wild``
     - 39-30-30-30
     - 1,579,474,223,104 to 1,677,184,729,088
     - 18,954 to 20,126 Gbit
     - 3,595 to 3,621
     - 400 to 403
   * - Any 2,048 prefixes
     - 40-29-30-30
     - at least 6,597,069,766,656
     - at least 79,165 Gbit
     - at most 4,097
     - at most 456

The 9-way search takes 924,972 bits per lane and bank in every row. The
nodes needed are those that a tree filled from the left would use, and
they were 5 or 6 of 9 at level 2 and 38 to 51 of 81 at level 3. The
table compiler spreads the intervals over all 6,561 leaves instead, so
every level-4 node holds a boundary.

The trie row for any 2,048 prefixes is the best-stride trie of one set
that every trie of that capacity must hold: 2,048 IPv6 /128 prefixes
that differ in their first 11 address bits. The per-set trie figures use
strides chosen for each set, which hardware with fixed strides cannot
do, so a trie built for every set must be sized for that worst case.
Note that the run covered only these 24 generated sets and the one
worst-case set, with no prefix lists taken from real rule sets.

Cookie
------

``ard_cookie`` makes and checks the SYN proxy's cookies. It takes every
operation in its slot cycle and gives its result exactly
``ARD_COOKIE_LAT`` = 34 cycles later, one operation per cycle. In the
slot cycle the unit decides the mode and reads the key. A key with SYN
set and ACK clear is hashed as a new SYN under the current key slot, and
every other key as a returning ACK under the slot that its cookie
(ACK - 1) names. The key, the key status and PX_MSS are copied into the
first stage, so an apply or a register write in a later cycle cannot
reach an operation already on its way.

The hash is SipHash-2-4 over the 43-byte message, which fills six
64-bit words. Each SipRound takes two stages, and each stage holds one
64-bit add per lane pair followed by a rotate and an xor. The first half
adds v1 into v0 and v3 into v2, the second adds v3 into v0 and v1 into
v2. The xor of a message word into v0 at the end of its compression, of
the next word into v3 and of 0xff into v2 before the finalization is
made behind the add of the word's last half round, so no stage holds a
second add. Only the first half round has logic in front of its adds
(the xor of the key, the initial constants and the first word). Every
other add takes both operands straight from registers.

Each add is split into eight 8-bit blocks. Every block above the lowest
forms its sum for a carry in of 0 and of 1, and a carry network three
levels deep picks one of the two. The nets of the block sums and of the
carry network are kept (``keep`` attribute), so that a synthesis that
honours the attribute cannot form a carry chain longer than one block.
Synthesis otherwise merged the blocks, and an
earlier prefix network written in the RTL, back into a ripple chain
wherever its estimate showed spare time, and the half round then missed
the clock in the whole design.

.. list-table::
   :header-rows: 1

   * - Stage (cycles after the slot)
     - Work
   * - 1
     - Mode, key slot and key select, copies of the key fields, the time
       step and PX_MSS
   * - 2
     - ISN, the cookie of an ACK, the hashed step and its match, MSS
       class and window scale of a SYN, the last two message words, the
       SipHash start and the first half round
   * - 3 to 25
     - The other half rounds of the six compressions (two SipRounds per
       word)
   * - 26 to 33
     - Finalization (four SipRounds)
   * - 34
     - The four lanes folded, check bits compared, result registered

A SYN takes the time step T = NOW >> 26 of its slot. An ACK hashes with
T when the cookie's STEP equals T mod 4 and with T - 1 (mod 64) when it
equals (T - 1) mod 4, so one hash serves either step. The result fields
that do not depend on the hash (the cookie of an ACK, the mode, whether
the named slot holds a key and the step matched, KEYED and the MSS) ride
beside the hash in their own delay line.

The pipeline is built from flops only. The synthesized unit holds
14,191 of them, with constant and unread bits removed.

.. list-table::
   :header-rows: 1

   * - Group
     - Flops
   * - Half-round state, 32 stages of 256 bits
     - 7,958
   * - Message words held until their last use
     - 3,681
   * - Result fields beside the hash
     - 1,632
   * - First stage (key, key fields, time step, PX_MSS)
     - 577
   * - Key slots and status
     - 259
   * - Valid bits and the result register
     - 84

The key registers carry no reset, only their valid bits and the current
slot do. A key therefore stays in its register across a reset, and the
cleared valid bit keeps it from validating any cookie. Until the first
apply, the check bits of a SYN's cookie come from an unset register and
are unknown in a four-state simulation. They are never used, because
PROXY acts as DENY until then.

Flow table
----------

An operation reads its four candidate buckets, one per table, compares
the 32 ways, decides in the update stage and writes back the buckets it
changed a fixed number of cycles later. Each table sees exactly one read
and at most one write per cycle. Operations one cycle apart can touch
the same flow or the same bucket, so the update stage is a one-cycle
loop whose bucket input comes from the youngest older operation that
wrote the same table and bucket, or from the RAM when none did. The
loop holds no arithmetic: window and liveness compares against both the
stored value and the candidate value of the operation ahead are made
before it, key equality with the operations ahead is computed early, and
each bucket carries per-way live bits and a live count.

The unit assumes that two packet operations of one port enter at least
three cycles apart, as the slot rotation issues them, and its bound
checker asserts it. The update stage relies on this assumption, because
a cookie ACK that creates an entry (P2), the server's packet of P8 and a
client's packet of the same flow in three adjacent cycles would give the
client's packet a delta formed from the DELTA read before the P2.

The hashed operation and its classification reach the flow table 24
cycles after the slot and wait in ten registers for the operation's
cookie, which arrives 34 cycles after the slot. From there the operation
spends ten cycles in the flow table: four stages that take the RAM data,
forward the writes in flight and precompute, the update stage, and five
output stages, two more than before the SYN proxy, for the translated
number, its checksum and the response descriptor. ``ard_ftab`` holds the
registered timeouts and connects the units below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Stages
     - Job
   * - ``ard_ftab_delay``
     - before entry
     - Holds the hashed operation and its classification in ten registers
       until its cookie arrives
   * - ``ard_ftab_ctx``
     - entry to update stage
     - Decodes the operation, relates it to the four operations ahead
       (same key, same side, same bucket, later microsecond) and carries
       its context
   * - ``ard_ftab_fwd``
     - f1 to f3
     - Merges the writes still in flight into the buckets, ages and flags
       every way (``ard_ftab_look``, ``ard_ftab_fix``), picks the
       candidate entry and its window sums (``ard_ftab_cand``) and
       subtracts the time from the timeout registers
   * - ``ard_ftab_precheck``
     - f4
     - Takes the write two ahead and makes every window and age compare
       (``ard_ftab_cmp``), those with a proxied acknowledgment
       (``ard_ftab_xcmp``), the proxy sums and the live counts
   * - ``ard_ftab_upd``
     - update stage
     - The one-cycle loop with ``ard_state`` and the placement
       (``ard_ftab_place``)
   * - ``ard_ftab_store``
     - read and write-back
     - The bucket RAMs, their init sweep after reset and the write-back
       registers, with ``ard_ftab_merge``, which puts the new entry or the
       scanner's rewrite into the bucket image after the write-back
       register, outside the loop
   * - ``ard_ftab_out``
     - after the update stage
     - Verdict, host result and statistics registers, the entry age, the
       translated number and its checksum, the response descriptor and
       the RST gap limiter

An entry holds 725 bits (``ARD_FE_W``): the 654 of the stateful
firewall and the SYN proxy's PXY, DELTA, MSSC, CWS and SENT. A bucket of
eight ways is therefore 5,800 bits wide. The proxy rows sit in
``ard_state`` beside the other verdict rows, and their arithmetic obeys
the loop rule like the rest. The precompute stages form the delta that a
server's packet of P8 would write (SEQ less the cookie held in DELTA, or
less the cookie of a P2 one or two ahead, whose entry the read does not
hold yet), the compares of a retransmitted cookie ACK against the stored
entry and against the entry that a P2 one ahead creates, and the resend
compare of now - SENT against PX_RESEND. The difference now - SENT is
formed a stage before its compare, from the entry as the operation three
ahead left it. A SENT written by the operation one or two ahead is that
operation's own time, so a compare of PX_RESEND with 0 or 1 is then
picked. The checks of a server's packet behind a P2 (ACK against C.END
and the limit against C.MAXEND, both the cookie ACK's SEQ) and the
liveness under the timeout of a host insert one ahead, which keeps SEEN,
are made beside the others and picked in the loop.

The server's packets are tracked with their own sequence numbers and the
client's with ACK + DELTA, so each window record stays in the numbers of
its own side. The window checks that use a client's acknowledgment are
made three times: untranslated, with the stored delta, and with the
delta that a server's packet of P8 one ahead writes. The acknowledgment
plus each delta is formed a stage early, and the window limit plus the
delta is compared in carry-save form. The stored delta is taken both as
read and as the write two ahead left it, and the limit plus each delta
is added at every scale, so the write two ahead and the scale pick
finished compares and sums. These adds and those of the acknowledgment
are made in 16-bit halves, with the upper half picked by the lower
carry. The limit that the operation one ahead writes into the other
record is registered already translated or not, so no select precedes
the compares that use it. The loop picks one result by the entry's PXY,
ORIG and STATE fields and by the write one ahead.

Only a forwarded packet is translated. The new number (ACK + DELTA or
SEQ - DELTA) and the descriptor's sums are formed after the first output
register, the checksum terms are added and the descriptor's fields
placed by kind after the second, and the checksum is folded and the RST
gap limiter decides after the third. Every operation reaches the limiter
a fixed time after its slot, so the limiter counts slot cycles in its
own cycles.

For the formal proofs the unit can be built smaller. ``BUCKETS`` and
``WAYS`` go down to 2, and ``TABLES`` (4 by default) can be 1 or 2. The
tables left out read as empty buckets and count as full for placement,
so an insert always goes to a table that exists.

The 32K entries are held as four tables of 1K buckets by 8 ways rather
than the two tables of 4K buckets by 4 ways that the requirements name,
because the latter cannot meet the collision target. ``make
model-placement`` places one sequence of random keys at 85 % occupancy
under churn in both geometries, each insert going to the emptier
candidate. The table gives the share of inserts that found every
candidate full.

.. list-table::
   :header-rows: 1

   * - Geometry
     - Inserts at 85 %
     - Every candidate full
   * - 4 tables of 1K buckets by 8 ways
     - 1,000,000
     - 176 (1.76 in 10,000)
   * - 2 tables of 4K buckets by 4 ways
     - 1,000,000
     - 306,888 (3,069 in 10,000)

On the RTL, ``make tb-churn`` fills the table to 85 % with lone SYNs and
then runs 100,000 steps of an RST that removes a held connection and a
SYN that creates a new one. 11 of the 100,000 SYNs fell back to the
collision action (1.10 in 10,000), the same count as the model's over the
same packets.

Verdict and counters
--------------------

Each port's delay line is a 1R1W RAM of 128 words written every cycle
and read 90 cycles later. The verdict ring holds 128 entries per port in
flops, written by the flow table (and directly by the slot unit for an
overrun). A packet's first beat reads its ring entry ARD_VP_LEAD = 4
cycles before it leaves, and the beats spend the last cycles in the
stages below, so every forwarded beat still leaves exactly 96 cycles
after it entered. The flow table must therefore write a verdict by 91
cycles after the packet's first beat, and a marked verdict with its
descriptor by 90, because the descriptor FIFO shows a new entry at its
head two cycles after the write. Bound checkers assert both. The flow
table's worst case is 87.

.. list-table::
   :header-rows: 1

   * - Register loaded at cycle (after entry)
     - Stage
   * - 91
     - Beat read from the delay line
   * - 92
     - Verdict lookup, descriptor pop, header capture, field offsets
   * - 93
     - Rewrite select of every byte lane, frame requests queued
   * - 94
     - Rewritten beat
   * - 95
     - Output register with the merge and the link meter, sampled at 96

The rewrite stages change a forwarded packet whose verdict has XLATE. In
the first stage every byte lane compares its frame offset with the start
of the translated field (XOFF + 4 for SEQ, XOFF + 8 for ACK) and of the
checksum (XOFF + 16). In the second stage the lanes that hit take their
byte of XVAL or XCSUM, most significant byte first. A field that
straddles two beats is split between them by the same compare, because
each beat carries its index within the packet. Dropped packets and
packets without XLATE pass unchanged.

The flow table writes a response descriptor with every verdict that has
MARK into a 16-deep FIFO of the trigger's port. The FIFO is popped when
the marked first beat reads its ring entry, never on a plain drop, so a
descriptor cannot be taken by another packet. The mark of the entry that
the next first beat will read is fetched a cycle ahead, with a verdict
written in that cycle passed around the ring, so the pop does not wait
for the ring's 128-way select. The Ethernet header and
its VLAN tags (14 + 4 x NVLAN bytes, the rest zero) are taken from that
beat and placed with the descriptor in a request for each frame of the
descriptor's kind. Frame A goes to the other output and frame B to the
trigger's own output.

Each output has a queue of eight requests in flops, with two write ports
so that both ports can queue in one cycle (port 0 first), and an
``ard_resp`` builder behind it. An output admits a request only while
fewer than eight of its frames are waiting, which counts the requests in
the queue and the frames inside the builder, so the figure is the
specification's queue of eight whatever the builder's latency. A request
that finds the output full is dropped and counts in GEN_DROP.

The output register takes either the delay-line beat or a generated
beat. A built frame of n beats is started when the delay-line frame
before it has ended, the next n stages of the delay line hold no beat
(forwarded or dropped) and the link meter is below LINK_SLACK. The
rewrite stages give the merge that view of the next cycles, so no
forwarded beat ever moves. The meter register holds the level after the
last beat sent, already drained by LINK_RATE, and each beat loads a step
(256 x wire bytes - LINK_RATE) and a limit (256 x (LINK_SLACK - wire
bytes)) beside the output register. A start then needs one compare of
the meter with the limit, which keeps the merge decision to one short
path at 450 MHz. The step and limit of a generated first beat are formed
beside those of any other beat, and the output register's multiplexer is
steered by stage bits alone, so the start decision only selects between
finished values. The meter register saturates at 2^32 - 1, which is the
drained level, as the specification's meter saturates before the bytes
of a cycle are added.

Generated frames have no latency promise. On an idle output a frame goes
out about 5 cycles after its trigger's first beat with the stand-in
builder of ``make test-vdgen``, but under dense forwarded traffic it
waits for a gap as long as itself, and in that test some frames waited
several thousand cycles. If you set LINK_RATE to 0, no frame starts once
the meter has reached LINK_SLACK, and with LINK_SLACK at 0 none starts
at all, so the queue fills and later frames are dropped.

The per-rule counters sit in one 1R1W RAM of 4,352 words of 128 bits,
updated when a packet's last beat leaves. One operation enters the
counter pipeline per cycle, chosen by priority: a host snapshot or clear
once the updates queued before it have drained, then the port updates
alternating between the ports, then the init or clear-all sweep. The
pipeline forwards pending updates, so back-to-back packets of one rule
are both counted, and a snapshot sees exactly the packets that left
before it was taken. A fixed port, port, host rotation was not used,
because a host operation must sit exactly in update order and the held
turns would then be lost under sustained reads.

Log records are assembled per port as the packet leaves (16 records per
port), and a reader alternates between the ports record by record. A
record keeps its place in the port's count until its last beat is taken
from the output queue, because the reader frees the metadata entry as
soon as it has queued the record's beats.

Generated frames
~~~~~~~~~~~~~~~~

Each output builds its generated frames in its own ``ard_resp``, which
can take one request from the output's queue in every cycle. The first
stage registers the request with its ends already chosen (swapped for
frame A, kept for frame B), its flags, options and padded length, and
the TTL or hop limit in force. Two checksum trees then run side by side
for four stages, one for the IPv4 header and one for the TCP
pseudo-header and segment. They add groups of four 16-bit words, then
groups of four partial sums, then the last two, and the fourth stage
folds the carries twice and complements the result. Each stage thus holds
one add of at most 21 bits or the two 16-bit folds. The request's fields
follow the trees in a delay line, and when both checksums are ready the
bytes are placed behind the trigger's MAC addresses and tags and
written into a buffer of four frames, together with the frame's beat
count and the keep of its last beat, so that the merge reads these from
the buffer's output without further logic. A frame can be taken six
cycles after its request was accepted, and it is held until the merge
takes it whole (``frame_pop``). The request side counts the frames in
the pipeline and the buffer together and lowers ``req_ready`` at four,
so the buffer never overflows. With every frame taken at once, four
requests are accepted in every seven cycles (``make test-resp``
measures 199 requests in 346 cycles).

Control
-------

``ard_ctl`` decodes the AXI4-Lite space. Table windows write through a
fill engine that issues one entry per request on the table port, and the
unit that owns the table answers when the RAM of that bank is free. The
command sequencer runs commands one at a time in order. Flow commands
take a maintenance slot through ``ard_slot`` and return through the flow
table. A commit waits for the window to be idle, writes the shadow bank's
policy-valid bit and generation, flips the epoch and then waits 48 cycles
for the old bank's operations to drain. Argument checks of flow inserts
are made here, so a bad command never takes a slot.

Timing
------

The whole design is synthesized at full size with the RAM macros
(``make synth``) at the slow corner of ASAP7 against a 2,222 ps clock,
and the flow table with its state function alone with its bucket RAMs as
black boxes (``make syn-ftab``, 2,222 ps). The parser and the label
search are also synthesized alone (``make syn-parse``,
``make syn-label``, 2,222 ps), and so are the cookie unit
(``make syn-cookie``, 2,222 ps) and one frame builder
(``make syn-resp``), whose
constraints leave 900 ps before its request word for the queue's read
multiplexer and take ``frame_pop`` 1,000 ps into the cycle. The
parser's constraints keep the top's
delays on its beats, and at the key output they leave 700 ps for the
slot queue's push and entry enables and 300 ps for the key bits. The
label search runs at full size with its node RAMs as macros, and its
ports keep 150 ps for the neighbouring registers. All use one set of
synthesis options, listed under Synthesis in the Tool flow document. The
layout runs at reduced sizes and is described in the known issues.

The figures of this revision are in the README's table of measured
results, and the known issues list every timing target that is missed.
``make synth`` and every unit synthesis build their design 100 ps inside
the clock and give their slack against the constraints, because
synthesis trades spare time for area until its own estimate is just met
and leaves some fan-out trees to layout. The margins move by some 100 ps
between runs with unrelated changes, as the known issues describe.

That synthesis builds an adder as a ripple chain unless its path is
critical, so the pipeline is arranged for it. Every stage holds at most
one 32-bit carry chain: the ages of every way, the window sums for all
16 scales and the timeout registers less the time are each formed a
stage before the compares that use them. The age of a way is formed from the
RAM data and from both write-back images, with every byte formed for
both carries and picked by the carry of the byte below, because the RAM
data arrive late through the row select of the macro tiles. A late select picks among
finished compares rather than among operands, and three-operand sums
are added in carry-save form. Where a compare asks whether such a sum is
above zero, only its sign takes the carry chain, and the zero test
checks without a chain that each bit gives out the carry that the next
bit needs. The window checks are made on every
version of the entry that the update stage can see: as read, as the
operation two ahead wrote it with either side as the own side, and as
the operation one ahead may write it from either side, with either
scale, or as a host. The side, the write two ahead and the relation and
scale of the operation one ahead then pick only one-bit results. The
records read are put in side order a stage early, and the own window
and limit are compared at each scale they can take. A zero window is
flagged a stage before the window sums, so that no compare precedes
their carry chains. The write-back merge reads its own copies of the
written way and entry, because their fan-out over every way of the
image would otherwise slow the copies that the loop reads. The valid
bits that the loop and the flag corrections read are merged from two
registers of the ways that the write sets and clears, because synthesis
merges a plain copy of the way register with the original. The
candidate's DELTA and SENT, which feed the adds of the translated
acknowledgment, the delta of a P8 and the time since SENT, are taken
from the registered buckets and way flags or from the entry written
three ahead, not from the candidate entry behind the merge. In the
output stages the translated number and the SEQ of the window update to
the client are added in 16-bit halves.

The IPv6 extension-header walk takes up to four headers in two cycles,
so each cycle holds two header steps. A cycle ahead, the slot decode
registers the fields of every 4-byte slot where a header can start:
the next-header byte, the faults, the L4 index after the header and the
one-hot pointer of the header that follows. A step then only selects
with its one-hot pointer, and it moves the pointer whether or not the
header has failed, because a finished walk reads the pointer no more.
The index after a fragment header is a constant of each slot. The walk
has no adder or decoder, at the cost of about 1,200 registers per
parser. The TCP option walk carries the last MSS option beside the last
window scale in every segment summary, so its depth is unchanged. Every
summary also carries four look-ahead flags, set while its walk has not
ended and its exit lies inside the 4, 8, 16 and 32 bytes around its
entry. The flags are found beside the byte summaries, so a merge enters
on a flag and compares no exit. Segments of two and four bytes are
merged in the cycle of the byte summaries, which leaves two merges in
each of the two cycles that follow.

The label search compares the address with the eight boundaries of a
node in 32-bit chunks while the node leaves its RAM, and joins the
chunks in the next cycle, so that a whole 129-bit compare never shares
a cycle with the branch count and the child index. The counter pipeline
merges the low halves of its older forwarding sources (the RAM word and
stages D to F) one stage early, so that its one-cycle loop holds only a
two-way choice and the 32-bit add.

Each stage of the cookie unit holds one 64-bit add and its xor.

The verdict unit is synthesized whole with its two frame builders and
its RAMs as macros (``make syn-verdict``). Its link meter adds each
step to the low 16 bits only and moves the high half by the carry or
borrow, whose neighbours are formed beside the add, because a plain
34-bit add with saturation missed the clock by 116 ps. The descriptor pop
reads the mark fetched a cycle ahead, and the builder's buffer holds each
frame's beats and last keep, so the start decision only selects finished
steps and limits.

RAMs
----

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
   * - Flow buckets (4 x 1,024 x 8 entries of 725 bits)
     - 23.8 Mbit
   * - RFC tables, two banks
     - 12.1 Mbit
   * - Label nodes, two lanes, two banks
     - 3.5 Mbit
   * - Delay lines, verdict rings, counters, log FIFO
     - about 0.8 Mbit
