Ardabil-SPC interface specification
===================================

Ardabil-SPC classifies the packets of two 100GbE directions and forwards
or drops each one after a fixed delay. Every beat you present on
``s_axis0`` leaves on ``m_axis0`` exactly L = 96 cycles later if its
packet is forwarded, and the same holds for port 1. Nothing you do on
the control port, no table state and no traffic on the other port
changes that delay. This document specifies everything you can observe
at the ports and registers. The field positions it names are those of
``rtl/ard_defs.vh`` and ``include/ard_regs.h``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``aclk``
     - in
     - 1
     - Clock, 450 MHz
   * - ``aresetn``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis0_tdata``, ``s_axis1_tdata``
     - in
     - 512
     - Frame bytes, byte i of the beat in bits 8i+7..8i
   * - ``s_axis0_tkeep``, ``s_axis1_tkeep``
     - in
     - 64
     - Contiguous from byte 0; only a ``tlast`` beat may be partial
   * - ``s_axis0_tlast``, ``s_axis1_tlast``
     - in
     - 1
     - Last beat of a frame
   * - ``s_axis0_tuser``, ``s_axis1_tuser``
     - in
     - 1
     - MAC error, meaningful on the ``tlast`` beat
   * - ``s_axis0_tvalid``, ``s_axis1_tvalid``
     - in
     - 1
     - Beat valid; may drop for any number of cycles inside a frame
   * - ``s_axis0_tready``, ``s_axis1_tready``
     - out
     - 1
     - High whenever the block is out of reset
   * - ``m_axis0_*``, ``m_axis1_*``
     - out
     - as input
     - ``tdata``, ``tkeep``, ``tlast``, ``tuser``, ``tvalid``; no ``tready``
   * - ``m_axis_log_tdata``
     - out
     - 512
     - Log records
   * - ``m_axis_log_tkeep``, ``m_axis_log_tlast``, ``m_axis_log_tvalid``
     - out
     - 64, 1, 1
     - Log stream control
   * - ``m_axis_log_tready``
     - in
     - 1
     - Log back-pressure, never reaches the packet path
   * - ``s_axil_*``
     - in/out
     - 12-bit address, 32-bit data
     - AXI4-Lite slave, all five channels
   * - ``irq``
     - out
     - 1
     - Level, OR of the enabled interrupt status bits

Port 0 carries one direction of the link and port 1 the other. A packet
that enters on ``s_axis0`` leaves on ``m_axis0``.

The streams carry Ethernet frames without the frame check sequence, which
the MAC adds, so a frame of n bytes on a port holds n + 24 bytes of the
link: 8 of preamble, 4 of frame check sequence and 12 of inter-frame gap.
A minimum-size Ethernet frame is therefore 60 bytes on a port. The link
carries 250/9 bytes per cycle at 100 Gb/s and 450 MHz, so 60-byte frames
sent back to back start 3.024 cycles apart on average (148.8 Mpps).

Timing
------

Cycle n is the rising edge E0 + n of ``aclk``, where E0 is the first edge
at which ``aresetn`` is sampled high. A transfer at cycle n happens at
that edge.

Latency
~~~~~~~

A beat accepted at cycle m leaves at cycle m + 96 if its packet is
forwarded, unchanged in ``tdata``, ``tkeep``, ``tlast`` and ``tuser``.
Gaps inside a packet are therefore kept as they came. A dropped packet's
beats never appear. The receiver on ``m_axis0`` and ``m_axis1`` must
take every beat.

Key and slot
~~~~~~~~~~~~

Each port's parser produces one key per packet at cycle p = n + D, where
n is the cycle of the packet's first beat and D = 16. Keys wait in an
8-deep FIFO per port for their port's slot. Cycle s belongs to port 0
when s mod 3 = 0, to port 1 when s mod 3 = 1, and to the maintenance
slot when s mod 3 = 2. The slot cycle of a packet is the smallest s > p
with s mod 3 equal to its port and s greater than the slot cycle of the
port's previous classified packet.

When a key arrives at cycle p and its FIFO already holds eight keys
(keys of the same port with p' <= p and slot s' > p), the packet is not
classified. It is dropped with reason OVERRUN and rule NONE, and the
overrun statistic and interrupt record it. At line rate this never
happens, because the frames of one port start at least three cycles
apart.

Stamps
~~~~~~

A packet carries the state of its slot cycle through the whole pipeline.

* The microsecond time is floor(s / 450) mod 2^32. The time counter
  starts at 0 at cycle 0 and reads in the TIME register.
* The bank epoch is the active epoch at cycle s. A commit flips it at one
  cycle between the start and the completion of the commit command, so
  every packet is classified and tracked wholly under one policy.
* The flush mark and flush rule are those in force at cycle s (see
  flush).

The maintenance slot carries at most one host flow command (insert,
query, delete or flush) in any 16 consecutive maintenance slots. The
others carry scanner steps once the flow-table init sweep is done.

Packet sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~

Packets of each port are numbered from 0 after reset, modulo 128. Log
records carry the number (PSEQ).

Reset
-----

While ``aresetn`` is low every ready and valid output is low, so no port
accepts a transfer. From cycle 0 on, ``s_axis*_tready`` and the AXI4-Lite
ready outputs are high, so a beat or a register access can complete at
cycle 1 at the earliest. ``m_axis*_tvalid`` stays low through cycle
96, so the first beat leaves in cycle 97 at the earliest.

A reset cuts whatever is in flight at the ports. A frame or log record
that is leaving when ``aresetn`` falls ends without ``tlast``, the rest of
a frame that is entering is taken as a new frame after reset, and a
pending AXI4-Lite response is lost. Reset the MACs, the log sink and the
AXI4-Lite master together with the block.

RAM contents are not trusted after reset. The flow table (1,024 cycles)
and the per-rule counters are swept clear after reset, and
STATUS.INIT_DONE rises when both sweeps are done. Flow commands and
commits wait for it. Both banks start without a valid policy, so until
the first commit every packet gets the no-policy action, which is drop
after reset. Table window writes need no sweep and work from cycle 1.
Every register returns to its reset value, the overlay slots are
invalid, the command and completion FIFOs and the queues of generated
frames are empty, the link meters are 0 and bank 0 is the active bank.

Parser
------

The parser reads the first 256 bytes (four beats) of each frame. A
header byte is usable only if its beat was accepted no later than cycle
n + 6. If the walk needs a byte of a later beat while the frame has not
ended, the key gets exception class LATE. A byte that the frame must hold
counts as needed even when the walk skips it (IPv4 options, the rest of
an extension header, TCP options after the end of the list). A byte
beyond the end of the frame gives the truncation classes below instead.

When the last beat of a frame is accepted no later than cycle n + 15
with ``tuser`` set, the key gets class MAC_ERROR, which takes precedence
over every other class. For longer frames the verdict is decided before
the error is known, and such a frame can already have updated flow
state. Every accepted ``tlast`` beat with ``tuser`` set counts in the
MACERR statistic of its port.

Otherwise the first fault met while walking the headers in order decides
the class. Within a layer each field is checked once its bytes are in
the frame, in header order. IPv4 checks the version and IHL, then the
total length against IHL x 4, then the header and the total length
against the frame. IPv6 checks the version, then that its 40 bytes are
in the frame, then the payload length. The frame's length counts as known
only when its last beat was accepted by cycle n + 6. Otherwise the IPv4
total-length and IPv6 payload-length checks against the frame are
skipped, and a needed byte past the bytes received by then gives LATE.
When the class is not zero every other key field is zero.

Ethernet
~~~~~~~~

After the two MAC addresses, EtherType 0x8100 or 0x88A8 introduces a
VLAN tag of four bytes, with at most two tags. A third tag gives NON_IP.
After the tags, 0x0800 is IPv4, 0x86DD is IPv6 and any other value gives
NON_IP. A frame that ends before its EtherType is complete gives
L2_RUNT.

IPv4
~~~~

The version must be 4, IHL at least 5 and the total length at least
IHL x 4, or the class is IPV4_HDR. The header must lie inside the frame
and the total length must not exceed the bytes from the IP header on,
or the class is L3_TRUNC. A longer frame is padding and is accepted.
Options are skipped. The address is placed in bits 127..96 of the
128-bit address field, the lower bits are zero and the family bit is 0.
The L4 length is the total length minus IHL x 4. A fragment offset other
than zero marks a non-first fragment (FRAG = 1), which carries no ports
and no TCP fields, and whose PAYLEN is the L4 length. A first fragment is parsed as a whole packet.

IPv6
~~~~

The version must be 6 and the payload length non-zero, or the class is
IPV6_HDR. The 40 header bytes must lie inside the frame and the payload
length must not exceed the frame's remaining bytes, or the class is
L3_TRUNC. Next-header values 0, 43 and 60 are extension headers of
(length + 1) x 8 bytes, and 44 is the fragment header of 8 bytes. A
fragment header with a non-zero offset sets FRAG and ends the walk with
its next header as protocol. At most four extension headers are walked
and each must end by byte 192 of the frame, or the class is IPV6_EXT.
An extension header that runs past the end of the frame gives L3_TRUNC.
Any other next header ends the chain and is the protocol. The L4 length
is the payload length minus the extension bytes, and a negative value
gives IPV6_EXT, also when the walk stops at a fragment header. Each
extension header is checked in this order: the limit of four headers,
its first two bytes (four for a fragment header) inside the frame, the
192-byte limit, and the whole header inside the frame.

An extension header cannot end at exactly byte 192, because the IPv6
header starts at byte 14, 18 or 22 and extension headers are multiples of
8 bytes.

TCP, UDP and ICMP
~~~~~~~~~~~~~~~~~

A TCP header needs 20 bytes inside the L4 length and inside the frame,
checked in that order, or the class is L4_TRUNC. A data offset below 5 gives TCP_HDR, and a
header longer than the L4 length or the frame gives L4_TRUNC. The key
holds the ports, sequence and acknowledgment numbers, flags, window and
PAYLEN = L4 length - data offset x 4. In the options, kind 0 ends the
list, kind 1 is one byte, and every other kind has a length byte. A
length below 2, an option running past the header, or a window-scale
option (kind 3) whose length is not 3 gives TCP_HDR. A valid window
scale sets WSOK and WSCALE = min(value, 14), and the last one wins. An
MSS option (kind 2) of length 4 sets MSSOK and MSS to its value, the last
one winning, and an MSS option of another length is skipped. The key
also holds the TCP checksum (CSUM, header bytes 16..17), the offset of
the TCP header from the first byte of the frame (L4OFF) and the number
of VLAN tags (NVLAN). These fields are zero for every other protocol and
for a non-first fragment.

UDP needs 8 bytes, or the class is L4_TRUNC, and PAYLEN is the L4 length
minus 8.

ICMP on IPv4 and ICMPv6 on IPv6 need 4 bytes, and echo messages (types
8 and 0, ICMPv6 128 and 129) need 8, or the class is L4_TRUNC. DPORT
holds the type in bits 15..8 and the code in bits 7..0, and SPORT holds
the echo identifier, or 0 for other messages. PAYLEN is the L4 length
minus 8 for echo and minus 4 otherwise. ICMP on IPv6 and ICMPv6 on IPv4
are handled as other protocols, whose ports are zero and whose PAYLEN is
the L4 length.

Exception classes
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Class
     - Name
     - Cause
   * - 0
     - NONE
     - Parsed
   * - 1
     - MAC_ERROR
     - Last beat with ``tuser`` by cycle n + 15
   * - 2
     - L2_RUNT
     - Frame ends inside the Ethernet header or a VLAN tag
   * - 3
     - NON_IP
     - EtherType not IPv4 or IPv6, or a third VLAN tag
   * - 4
     - IPV4_HDR
     - Bad version, IHL or total length
   * - 5
     - IPV6_HDR
     - Bad version or zero payload length
   * - 6
     - IPV6_EXT
     - More than four extension headers, or one ending past byte 192
   * - 7
     - L3_TRUNC
     - IP header or extension header beyond the frame
   * - 8
     - L4_TRUNC
     - L4 header beyond the frame or the L4 length
   * - 9
     - TCP_HDR
     - Data offset below 5 or malformed options
   * - 10
     - LATE
     - A needed header byte arrived after cycle n + 6

Classification
--------------

Rules
~~~~~

An RFC rule has a source and a destination prefix, a source and a
destination port range, a protocol or any, and an action. Its index,
0 to 4,095, is its priority, lower first, and its rule id. Prefixes are
taken on the 129-bit address line {family, address}, with the family
bit on top. A length of 0 matches any address, 1 matches the family
only, and an IPv4 or IPv6 /n prefix has line length n + 1. A rule whose
source or destination port range is not the full 0 to 65,535 never
matches a non-first fragment.

.. list-table::
   :header-rows: 1

   * - Action
     - Code
     - Meaning
   * - DENY
     - 0
     - Drop
   * - ALLOW
     - 1
     - Forward statelessly; a live flow entry is still updated
   * - CREATE
     - 2
     - Forward; a lone SYN or a first UDP or ICMP echo request may create an entry
   * - CHECK
     - 3
     - Forward only with a live flow entry
   * - PROXY
     - 4
     - Answer a lone SYN with a cookie and open the connection to the server only for a valid cookie ACK (see SYN proxy); DENY until a key is applied

Codes 5 to 7 are not assigned, and a rule or DEFAULT_ACTION that holds
one acts as DENY in every row of the verdict order.

Overlay rules (see overlay) have rule ids 4,096 + slot. Rule id 8,191
(NONE) marks a packet that no rule decided.

Labels
~~~~~~

Each address field maps to an 11-bit label and an uncovered bit through
a four-level search over the address line (source tables 0 to 3,
destination tables 4 to 7). Level k holds 1, 9, 81 and 729 nodes, and
the table address is the node index within the level. A node holds
eight 129-bit boundaries b0 to b7, boundary i at entry bits
129i + 128 .. 129i, in non-decreasing order. The branch is the number
of boundaries at or below the line (0 to 8), the search starts at node
0 of level 1, and the node at the next level is node x 9 + branch. A
level-4 node also holds nine 12-bit leaves at bits 1032 + 12j, each
{uncovered, label}, and the lane returns the leaf of its branch. Nodes
are 1,032 bits wide at levels 1 to 3 and 1,140 bits at level 4.

The table compiler makes the label of an address the id of its longest
matching prefix among the field's distinct prefixes, the wildcard
counting as the /0 prefix. The uncovered bit is set when no prefix
covers the address and the field has no wildcard, and it forces the RFC
result to no match. Any 2,048 prefixes per field, IPv4 and IPv6 mixed,
fit.

RFC phases
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Table
     - Id
     - Entries
     - Index
   * - PH0_SPORT
     - 8
     - 65,536
     - source port
   * - PH0_DPORT
     - 9
     - 65,536
     - destination port
   * - PH0_PROTO
     - 10
     - 4,096
     - {FRAG, protocol, flag class}
   * - PH1 (T1)
     - 11
     - 65,536
     - ((sport_id x CNT_DPORT + dport_id) x CNT_PROTO + proto_id) mod 2^16
   * - PH2 (T2)
     - 12
     - 131,072
     - (src_label x CNT_DLABEL + dst_label) mod 2^17
   * - PH3 (T3)
     - 13
     - 65,536
     - (t1_class x CNT_T2 + t2_class) mod 2^16

Entries are 16 bits. The flag class is {RST, ACK, SYN} of a TCP packet
that is not a fragment, and 0 otherwise. For ICMP and ICMPv6 the ports
are those of the key (identifier, and type and code). A T3 entry holds
the match bit (15), the action (14..12) and the rule index (11..0).

The four class counts are per-bank registers in table 14 (BANKREG):
address 0 CNT_DPORT, 1 CNT_PROTO, 2 CNT_DLABEL and 3 CNT_T2, 16 bits,
reset 0. Every table and count exists once per bank, and a packet uses
the bank of its stamped epoch in every phase.

Overlay
~~~~~~~

The overlay holds 256 rules, all invalid after reset. A rule is 384 bits
(twelve words).

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 127..0
     - SRC
     - Source address
   * - 255..128
     - DST
     - Destination address
   * - 263..256
     - SLEN
     - Source length on the address line, 0 to 129 (larger acts as 129)
   * - 264
     - SFAM
     - Source family
   * - 279..272
     - DLEN
     - Destination length on the address line
   * - 280
     - DFAM
     - Destination family
   * - 303..288, 319..304
     - SPLO, SPHI
     - Source port range
   * - 335..320, 351..336
     - DPLO, DPHI
     - Destination port range
   * - 359..352
     - PROTO
     - Protocol
   * - 360
     - PANY
     - Any protocol
   * - 379..368
     - PRIO
     - Priority
   * - 382..380
     - ACT
     - Action
   * - 383
     - VALID
     - Rule in use

A packet matches a valid rule when the top SLEN bits of its source line
equal those of {SFAM, SRC}, the same holds for the destination, both
ports are inside their ranges, and the protocol matches or PANY is set.
A rule whose port ranges are not both full never matches a non-first
fragment. The winner among matching overlay rules is the one with the
smallest (PRIO, slot). It beats the RFC winner r when PRIO <= r, and
always when no RFC rule matched. The combined list therefore has one
order, in which an overlay rule of priority p sits just before RFC rule
p and overlay rules of equal priority go by slot. A packet that matches nothing gets
the DEFAULT_ACTION register's action and rule NONE.

An overlay write is applied between two slots before its write response
is returned. Every packet slotted before the OVL_CMD write was accepted
sees the old rule, every packet slotted after the response sees the new
rule, and a packet slotted in between sees one or the other, wholly.

Flow table
----------

All time and sequence arithmetic is modulo 2^32, and (int32)(a - b)
denotes the 32-bit difference read as a signed number.

Keys and sides
~~~~~~~~~~~~~~

A packet's endpoints A = (source address, source port) and
B = (destination address, destination port) are compared as 144-bit
numbers {address, port}. When A <= B the low endpoint is A and the
packet's side is 0, otherwise the low endpoint is B and the side is 1.
For ICMP and ICMPv6 echo messages both endpoints use the echo identifier
as their port, so both directions find one entry. The canonical key is
{protocol, high port, low port, high address, low address, family}, 297
bits with the family at bit 0. The window record of side 0 is WR0 and
that of side 1 is WR1, and ORIG holds the originator's side.

Hashes and placement
~~~~~~~~~~~~~~~~~~~~

The canonical key, zero-extended to 304 bits, is taken as 38 bytes with
byte i = K[8i+7 .. 8i]. h1 is the standard reflected CRC-32 (polynomial
0x04C11DB7, initial value and final XOR 0xFFFFFFFF) of those bytes, and
h2 is CRC-32C (reflected polynomial 0x82F63B78, same initial value and
final XOR). With m1 = h1 + SALT0 and m2 = h2 + SALT1 modulo 2^32, the
candidate buckets are m1[9:0] in table 0, m1[25:16] in table 1, m2[9:0]
in table 2 and m2[25:16] in table 3. Two different polynomials keep the
hashes independent, and the carries of the salt addition keep a crafted
all-table collision from surviving a salt change. The salts can be
written only until the first command is pushed after reset. Until then
no bank has a valid policy and no flow command has run, so the table is
empty, and a salt change can never strand an entry in buckets that its
key no longer hashes to.

Each of the four tables holds 1,024 buckets of 8 ways. An entry is live
for an operation when it is valid, (now - SEEN) <= TMO as unsigned
numbers, and it is not flushed (RULE equal to the stamped flush rule
with FMARK different from the stamped flush mark). An entry that is not
live is a miss and a free way, whether or not the scanner has removed
it yet. A hit is a live entry whose key equals the canonical key, and a
key is never held twice. A new entry goes to the candidate bucket with
the fewest live entries, the lowest table on a tie, and there to the
lowest free way. When all four candidates hold eight live entries the
table is full for that key.

Entry format
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - VALID
     - 1
     - Entry in use
   * - KEY
     - 297
     - Canonical key
   * - STATE
     - 4
     - Flow state
   * - ORIG
     - 1
     - Originator's side
   * - HOST
     - 1
     - Inserted by the host
   * - FMARK
     - 1
     - Flush mark at insertion
   * - RULE
     - 13
     - Rule id that created the entry
   * - GEN
     - 2
     - Policy generation
   * - SEEN
     - 32
     - Time of the last accepted packet, in microseconds
   * - TMO
     - 32
     - Timeout in microseconds
   * - WR0, WR1
     - 135 each
     - Window records: END, MAXEND, MAXWIN (32 each), SCALE (4), UNKNOWN, FIN, FINACK, FINEND (32)
   * - PXY
     - 1
     - Entry of the SYN proxy
   * - DELTA
     - 32
     - The cookie in PROXY_SYN_SENT, then the server's ISN less the cookie
   * - MSSC
     - 2
     - MSS class of the cookie
   * - CWS
     - 4
     - The client's window scale from the cookie, 15 for none
   * - SENT
     - 32
     - Time the last SYN to the server was sent, in microseconds

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Timeout register
   * - SYN_SENT
     - 1
     - TIMEOUT[0]
   * - SYN_RECV
     - 2
     - TIMEOUT[1]
   * - ESTABLISHED
     - 3
     - TIMEOUT[2]
   * - CLOSING
     - 4
     - TIMEOUT[3]
   * - CLOSED
     - 5
     - TIMEOUT[4]
   * - UDP_NEW
     - 6
     - TIMEOUT[5]
   * - UDP_REPLIED
     - 7
     - TIMEOUT[6]
   * - ICMP_NEW
     - 8
     - TIMEOUT[7]
   * - ICMP_REPLIED
     - 9
     - TIMEOUT[8]
   * - PROXY_SYN_SENT
     - 10
     - TIMEOUT[9]

When an accepted packet changes the state, TMO takes the new state's
register. While the state stays, TMO stays, so a host-set timeout lasts
until the state changes. An accepted packet sets SEEN to its time.

Verdict order
~~~~~~~~~~~~~

The first row that applies decides the packet's verdict. Under PROXY,
the rows of the SYN proxy come between rows 4 and 5, and for an entry
of the SYN proxy they apply under every action but DENY (see SYN proxy).

.. list-table::
   :header-rows: 1

   * - Row
     - Condition
     - Result
   * - 1
     - Exception class set
     - Forward if EXC_ACTION has the class bit, reason EXCEPTION, rule NONE, no flow access
   * - 2
     - Stamped bank has no valid policy
     - Forward if NOPOLICY_ACTION, reason NO_POLICY, rule NONE, no flow access
   * - 3
     - Non-first fragment, or a protocol other than TCP, UDP and ICMP or ICMPv6 echo
     - DENY drops (reason DENY_RULE, or DEFAULT without a match), any other action forwards (FWD_STATELESS), no flow access
   * - 4
     - Hit on an entry whose GEN differs from the stamped bank's generation
     - See revalidation
   * - 5
     - DENY
     - Drop, reason DENY_RULE (DEFAULT without a match), entry untouched
   * - 6
     - ALLOW
     - Forward, reason FWD_RULE; on a hit the state machine runs and writes its update when it accepts, or removes the entry on an in-window RST, without changing the verdict; a miss inserts nothing
   * - 7
     - CREATE or CHECK, hit
     - The state machine decides: accept forwards (FWD_FLOW) and updates the entry, reject drops (OUT_OF_STATE) and leaves it untouched, an in-window RST forwards and removes it
   * - 8
     - CREATE, miss, a lone SYN, any UDP packet or an ICMP or ICMPv6 echo request
     - Insert and forward (FWD_FLOW); with the table full for the key, the collision action (COLLISION_ACTION, reason COLLISION)
   * - 9
     - CREATE or CHECK, miss, anything else
     - Drop, reason NO_ENTRY

A lone SYN has SYN set and ACK, RST and FIN clear. A SYN+ACK has SYN and
ACK set and RST and FIN clear. A dropped packet never changes an entry,
and in particular never refreshes SEEN. A packet that
the state machine rejects counts in OUT_OF_STATE under any action,
ALLOW included. The only drop
that changes the table is the revalidation removal below. One exception
applies to row 7: a TCP entry in CLOSED hit by a lone SYN under a CREATE
rule is restarted in place as a new SYN_SENT entry of that packet, as if
it had been inserted, and the packet is forwarded. A client without
TIME-WAIT can therefore reconnect at once from the same port. The
restart replaces the entry whole, so it applies also to a stale entry
hit from the responder's side, and the new entry takes the packet's
generation. A restart does not count in INSERT, and neither does a host
insert that finds its key (EXISTS).

Revalidation
~~~~~~~~~~~~

A commit with ARD_REVALIDATE gives the new bank a generation one above
the old bank's, and a plain commit copies it. On a hit whose GEN differs
from the stamped bank's generation G, a packet from the originator's
side revalidates the entry (GEN becomes G and the rows above continue
with the hit) when its action is CREATE or PROXY, or CHECK for a
host-inserted entry. Under any other action, DENY included, the entry is removed and
the packet dropped with reason REVALIDATE. A packet from the other side
continues with the hit under its own action, but it changes neither
SEEN nor GEN, so a responder alone cannot keep a revoked flow alive.

New entries
~~~~~~~~~~~

An entry created by a packet is valid with the canonical key, state
SYN_SENT, UDP_NEW or ICMP_NEW, ORIG set to the packet's side, HOST clear,
FMARK and GEN from the packet's stamps, RULE from its classification,
SEEN set to its time and TMO from the state's register. A TCP entry fills
the sender's window record from the SYN, and the other record starts
unknown with every other field zero. UDP and ICMP entries keep zero
records.

TCP window tracking
~~~~~~~~~~~~~~~~~~~

For a packet from side S to side R, end = SEQ + PAYLEN + SYN + FIN, and
the scaled window is WIN when SYN is set and WIN << S.SCALE otherwise.
When ACK is clear the acknowledgment value used is R.END. A record holds
END (highest sequence end S sent), MAXEND (highest acknowledgment plus
window that R advertised, the limit of S's sequence), MAXWIN (largest
scaled window S advertised), SCALE and the UNKNOWN, FIN, FINACK and
FINEND fields.

.. list-table::
   :header-rows: 1

   * - Check
     - Condition
     - Skipped when
   * - C1
     - (int32)(SEQ - S.MAXEND) <= 0
     - S unknown
   * - C2
     - (int32)(end - (S.END - R.MAXWIN)) >= 0
     - S or R unknown
   * - C3
     - (int32)(ack - R.END) <= 0
     - R unknown
   * - C4
     - (int32)(ack - (R.END - mw)) >= 0, mw = S.MAXWIN, or 66,000 when S.MAXWIN is 0
     - S or R unknown

A packet is in window when every check that is not skipped passes. An
RST is in window when C1 and C2 pass.

A record is filled when S is unknown, or by the SYN or SYN+ACK that opens
the side. The fill sets END to end, MAXWIN to the larger of the scaled
window and 1, MAXEND to END + MAXWIN, and clears UNKNOWN. A SYN or
SYN+ACK also sets SCALE to WSCALE when WSOK, else 0. A filled packet is
accepted without the checks.

On every accepted packet, after any fill, MAXWIN takes the larger of
itself and the scaled window, END takes end when (int32)(end - END) > 0,
and when ACK is set and (int32)(ack + window - R.MAXEND) > 0, R.MAXEND
takes ack + window. R.MAXEND is updated even while R is unknown, and a
later fill of R overwrites it.

A host-inserted entry has both records unknown with SCALE 14, the largest
legal scale, because the host does not know the scale the connection
negotiated. A record filled later by an ordinary packet keeps that
scale, and one filled by a SYN or SYN+ACK takes the scale the packet
carries, as in any other entry.

TCP states
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Packet
     - Outcome
   * - SYN_SENT
     - Lone SYN from the originator
     - Accept (retransmission), refill the record
   * - SYN_SENT
     - SYN+ACK from the other side with ack = originator END
     - Fill the responder's record, update, SYN_RECV
   * - SYN_SENT
     - RST+ACK from the other side with ack = originator END, or RST from the originator
     - Remove
   * - SYN_RECV
     - ACK from the originator without SYN or RST, in window, ack = responder END
     - ESTABLISHED, and a FIN in it then counts as below
   * - SYN_RECV
     - Lone SYN from the originator, or SYN+ACK from the responder with ack = originator END
     - Accept, no change of state
   * - SYN_RECV
     - RST in window
     - Remove
   * - ESTABLISHED, CLOSING
     - SYN set
     - Reject
   * - ESTABLISHED, CLOSING
     - RST
     - Remove when in window, else reject
   * - ESTABLISHED, CLOSING
     - Any other packet in window
     - Accept; FIN sets S.FIN, S.FINEND = end and CLOSING; an ACK with R.FIN set and (int32)(ack - R.FINEND) >= 0 sets R.FINACK; both FIN and both FINACK give CLOSED
   * - CLOSED
     - Lone SYN
     - Restart under CREATE (see verdict order), else reject
   * - CLOSED
     - RST in window
     - Remove
   * - CLOSED
     - Any other packet in window
     - Accept, no change of state (a final ACK or a retransmitted FIN)

Any packet that the table does not list for the state is rejected, and so
is any packet out of window. A comparison of the acknowledgment with a
record's END is taken as met while that record is unknown, so a
host-inserted entry in SYN_SENT or SYN_RECV can complete its handshake.
A retransmitted SYN or SYN+ACK in SYN_RECV does not refill its sender's
record.

UDP and ICMP
~~~~~~~~~~~~

Every UDP packet of a live entry is accepted. One from the other side
moves UDP_NEW to UDP_REPLIED. ICMP and ICMPv6 echo entries behave the
same way with ICMP_NEW and ICMP_REPLIED.

Scanner
~~~~~~~

Each scanner step takes one bucket index in all four tables, starting
at 0 and wrapping after 1,023. It removes every entry that is not live,
gives every live entry the current flush mark, and gives every live entry
whose GEN differs from the current generation G the value G - 1 mod 4.
Stale generations therefore never alias after a later revalidating
commit, because such a commit waits for the previous revalidation sweep.
A sweep takes at most 1,024 x 16 / 15 maintenance slots (7.3 us), so an
idle entry is removed no later than its timeout plus 8.3 us.

Flush
~~~~~

A flush of rule r takes a maintenance slot. In that slot the flush mark
flips and r becomes the flush rule, so from that slot on every operation
treats an entry of rule r with the old mark as not live. Entries
created later carry the new mark and are not affected. The flush
completes once a full sweep that started after its slot has been
written back, and a second flush waits for that.

Host flow commands
~~~~~~~~~~~~~~~~~~

You give the key with the originator as source. Each command takes a
maintenance slot and goes through the same read-modify-write path as the
packets.

.. list-table::
   :header-rows: 1

   * - Command
     - Outcome
   * - FLOW_INSERT (key, state, timeout, rule)
     - BAD_CMD when the protocol is not TCP, UDP, ICMP on IPv4 or ICMPv6 on IPv6, the state does not fit the protocol or the timeout is outside 1,000 to 3,600,000,000. On a hit the entry is rewritten as a new host entry and the status is EXISTS. On a miss a host entry is placed (DONE), or the status is TABLE_FULL.
   * - FLOW_QUERY (key)
     - DONE with state, age (now - SEEN), rule and timeout, or NOT_FOUND
   * - FLOW_DELETE (key)
     - Removes the entry and returns its fields with DONE, or NOT_FOUND
   * - FLOW_FLUSH (rule)
     - DONE after the flush sweep, BAD_CMD for a rule id above 4,351

A host entry has HOST set, ORIG set to the side of the given source,
FMARK and GEN from the command's stamps, SEEN set to its time, the given
rule and timeout, and both window records unknown with SCALE 14. The
TCP states SYN_SENT to CLOSED, the UDP states and the ICMP states fit
their protocols.

A FLOW_INSERT refused with BAD_CMD takes no maintenance slot. The
completion of an insert, refused or not, carries no entry fields
(state 0, age 0, rule NONE, timeout 0), and so does a query or delete
that ends NOT_FOUND. An ICMP or ICMPv6 key must be an echo message,
whose destination port holds type 8 or 128 (or the replies 0 and 129).

A host command and a packet of the same key take different slots, and
their order is that of the slots, which you cannot choose. Either order
may occur, and both outcomes are correct.

SYN proxy
---------

A rule whose action is PROXY protects its servers from SYN floods. The
block answers a client's lone SYN itself with a SYN+ACK whose sequence
number is a cookie, keeps no state for it, and opens the connection to
the server only when the client's ACK returns a valid cookie. From then
on the block translates the server's sequence numbers in every packet of
the connection. Forwarded packets still leave exactly L = 96 cycles after
they entered. The frames that the block generates are merged into the
gaps of the outputs and have no latency promise.

In this section C is the client, which sends its SYN on port p, and S is
the server, which answers on port q = 1 - p. Output ``m_axis`` p leads
toward S and output ``m_axis`` q toward C. A frame that the block sends
back toward the sender of the packet that caused it goes out on the
other output. A frame sent onward in that packet's direction goes out on
the packet's own output.

A lone SYN has SYN set and ACK, RST and FIN clear. A cookie ACK has ACK
set and SYN, RST and FIN clear. ISN(C) is the initial sequence number of
C, SEQ, ACK and WIN are the packet's own fields.

Keys
~~~~

The cookie is keyed by one of two 128-bit SipHash keys. You write a key
into PX_KEY[0..3] (key byte 4j + b in bits 8b + 7..8b of PX_KEY[j]) and
apply it by writing PX_KEY_APPLY. The first apply after reset loads key
slot 0 and every later apply loads the other slot, so a new key always
replaces the older one, and the slot just loaded is the current key. A
key is applied whole between two slots before the write response is
returned. A packet slotted before the PX_KEY_APPLY write was accepted
uses the old keys, a packet slotted after its response the new ones, and
a packet slotted in between one or the other, wholly. PX_STATUS shows
which slots hold a key and which is current. Until the first apply, the
PROXY action acts as DENY in every row of the verdict order.

Cookie
~~~~~~

The cookie is a 32-bit sequence number.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3..0
     - WS
     - C's window scale, min(value, 14), or 15 when C's SYN had no window-scale option
   * - 5..4
     - MSSC
     - MSS class: the largest i for which PX_MSS[i] <= C's MSS option, or 0 when there is none or C's SYN has no MSS option
   * - 6
     - KEY
     - Key slot that made the check bits
   * - 8..7
     - STEP
     - Time step T mod 4
   * - 31..9
     - CHECK
     - Bits 22..0 of the SipHash-2-4 value

The time step T is the packet's slot time in microseconds divided by
2^26 (floor), a number from 0 to 63 that advances about every 67 s. The
check bits are SipHash-2-4 (c = 2, d = 4) under the key of slot KEY over
a 43-byte message.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0..15
     - C's address, in network order (IPv4 in bytes 0..3, the rest zero)
   * - 16..31
     - S's address, the same way
   * - 32..33, 34..35
     - C's port, S's port, in network order
   * - 36..39
     - ISN(C), in network order
   * - 40
     - T
   * - 41
     - MSSC x 16 + WS
   * - 42
     - Family, 0 for IPv4 and 1 for IPv6

SipHash's key k0 is key bytes 0..7 and k1 bytes 8..15, each read as a
little-endian 64-bit number, and its value is the little-endian number
of its 8 output bytes. For a lone SYN the block takes ISN(C) = SEQ, the
current key and the current step. For a cookie ACK it takes the cookie
c = ACK - 1 and ISN(C) = SEQ - 1, and c is valid when all of these hold:

* a key has been applied to slot c.KEY;
* c.STEP equals T mod 4 (T' = T) or (T - 1) mod 64 mod 4 (T' = T - 1 mod 64);
* c.CHECK equals the check bits made from ISN(C), c.MSSC, c.WS, T' and
  the key of slot c.KEY.

A cookie therefore stays valid for at least one and at most two time
steps. An ACK with random ACK and SEQ passes with probability 2^-24 when
both key slots hold keys (one half for STEP, 2^-23 for CHECK) and 2^-25
when only one does.

Exchange
~~~~~~~~

The proxy rows below extend the verdict order. They apply to TCP packets
without an exception class, with a valid policy in the stamped bank, that
are not non-first fragments and whose revalidation (row 4) did not remove
their entry. Rows P1 to P4 apply on a miss, and on a hit of a CLOSED
entry by a lone SYN, under PROXY. Rows P5 to P12 apply on a hit of an
entry whose PXY bit is set, under every action but DENY. Under DENY such
a hit drops the packet (DENY_RULE) and generates nothing. The first row
that applies decides.

.. list-table::
   :header-rows: 1

   * - Row
     - Packet and entry
     - Flow table
     - Verdict
     - Generated frames
   * - P1
     - Lone SYN under PROXY, miss or CLOSED entry
     - Unchanged, or the CLOSED entry removed (counts in REMOVE)
     - Drop, PROXY
     - COOKIE: SYN+ACK back to C
   * - P2
     - Cookie ACK under PROXY, miss, valid cookie
     - New entry in PROXY_SYN_SENT (below); on a full table none, counted in COLLISION
     - Drop, PROXY; COLLISION when the table is full
     - SYN onward to S, none when the table is full
   * - P3
     - Cookie ACK under PROXY, miss, invalid cookie
     - Unchanged
     - Drop, COOKIE
     - RST back to C, under the RST gap
   * - P4
     - Any other TCP packet under PROXY, miss
     - Unchanged
     - Drop, NO_ENTRY
     - None
   * - P5
     - From C, PROXY_SYN_SENT, cookie ACK with SEQ = C.END, ACK = DELTA + 1 and PAYLEN = 0
     - SEEN set to the packet's time; SENT set when the SYN is sent
     - Drop, PROXY
     - SYN onward to S again when (int32)(now - SENT) >= PX_RESEND, else none
   * - P6
     - From C, PROXY_SYN_SENT, RST set
     - Removed (REMOVE)
     - Drop, PROXY
     - None
   * - P7
     - From C, PROXY_SYN_SENT, anything else
     - Unchanged
     - Drop, PROXY
     - None
   * - P8
     - From S, PROXY_SYN_SENT, SYN and ACK set, RST clear, ACK = C.END
     - ESTABLISHED (below)
     - Drop, PROXY
     - ESTAB: ACK back to S and window update onward to C
   * - P9
     - From S, PROXY_SYN_SENT, RST set
     - Removed (REMOVE)
     - Drop, PROXY
     - RST onward to C
   * - P10
     - From S, PROXY_SYN_SENT, anything else
     - Unchanged
     - Drop, PROXY
     - None
   * - P11
     - From S, proxied ESTABLISHED, CLOSING or CLOSED, SYN and ACK set, RST clear
     - Unchanged
     - Drop, PROXY
     - ESTAB again, from this packet
   * - P12
     - Any other packet of a PXY entry in a state other than PROXY_SYN_SENT
     - Rows 6 and 7 as for any entry, with the translated numbers
     - As the state machine decides (FWD_FLOW or OUT_OF_STATE), translated when forwarded
     - None

Besides these rows, a cookie ACK under CREATE or CHECK that misses (row
9, dropped with NO_ENTRY) and carries a valid cookie gets an RST back to
C under the RST gap, so a client caught by a commit that turned PROXY
into another action reconnects. Under PROXY, UDP, ICMP and every other
packet that no P row takes are handled as under CREATE, and a non-first
fragment or another protocol is forwarded (FWD_STATELESS). A P row
decides ahead of the row 6 and 7 handling of an ALLOW, CREATE, CHECK or
PROXY hit, so a packet that the proxy consumes is always dropped.

The entry made by P2 is valid with the canonical key, STATE
PROXY_SYN_SENT, ORIG set to C's side, HOST clear, FMARK and GEN from the
packet's stamps, RULE from its classification, SEEN and SENT set to its
time, TMO from TIMEOUT[9], PXY set, DELTA = c, MSSC = c.MSSC and CWS =
c.WS. C's window record gets END = SEQ, MAXEND = SEQ, MAXWIN = WIN << s
and SCALE = s, where s is c.WS or 0 when c.WS is 15. S's record starts
unknown with every other field zero. The insert counts in INSERT and
COOKIE_VALID. When the table is full for the key, the cookie ACK is
dropped with reason COLLISION whatever COLLISION_ACTION says, because
the server has never seen the connection.

P8 makes the entry ESTABLISHED with TMO from TIMEOUT[2] and SEEN set to
the packet's time. DELTA becomes SEQ - c, where c is the cookie held in
DELTA. S's record and C's MAXEND are updated as the state machine
updates them for the responder's SYN+ACK in SYN_SENT, with S's SCALE
from S's own window-scale option (0 without one). When S's option
is absent or differs from PX_ADV.WSCALE while c.WS is not 15, the
WS_MISMATCH statistic counts it. The row counts in PX_ESTAB.

On an entry whose GEN differs from the stamped generation, P5 and P8
write SEEN and GEN as rows 6 and 7 do. A packet from C that revalidates
the entry also writes GEN, and S's packet in P8 changes neither SEEN
nor GEN. The rows that leave the entry unchanged write neither. In P5,
PX_RESEND is an unsigned number, so a value of 2^31 or more never sends
the SYN again.

For a packet of a PXY entry in a state other than PROXY_SYN_SENT, the
packet from C is tracked and forwarded with ACK + DELTA in place of its
acknowledgment number (when its ACK flag is set). The packet from S is
tracked with its own sequence number and forwarded with SEQ - DELTA in
place of it. Each window record so stays in the numbers of its own side:
C's record and S's acknowledgments in C's numbers, S's record and C's
translated acknowledgments in S's, as P8 filled S's record from S's own
sequence number. A forwarded packet whose number was translated leaves
with that field replaced and its TCP checksum updated (see translation).
The verdict's XSEL, XOFF, XVAL and XCSUM are zero when XLATE is clear.
Under an ALLOW rule such a packet gets the verdict of row 6 (forwarded
with FWD_RULE, whatever the state machine decides), and it is translated
all the same.

Flush, delete, query and expiry treat PXY entries as any other, and
PROXY_SYN_SENT expires after TIMEOUT[9]. A host insert never creates a
PXY entry, and an insert with state PROXY_SYN_SENT is refused with
BAD_CMD. A host insert that finds a PXY entry changes only its STATE,
TMO, RULE and HOST, and keeps PXY, DELTA, MSSC, CWS, SENT and both window
records. Its SEEN, ORIG, FMARK and GEN stay as well, so the new timeout
counts from the flow's last accepted packet and C stays the originator
whichever endpoint you give as the source. A revalidating commit treats PROXY as a create action, and an
entry revalidated under CREATE or PROXY keeps its proxy fields.

Generated frames
~~~~~~~~~~~~~~~~

The values of each frame are computed when its trigger passes the flow
table. Frame kinds:

.. list-table::
   :header-rows: 1

   * - Kind
     - Direction
     - Flags
     - SEQ
     - ACK
     - Window
     - Options
   * - COOKIE
     - back to C
     - SYN, ACK
     - cookie
     - SEQ + 1
     - 0
     - MSS = PX_ADV.MSS; window scale PX_ADV.WSCALE when C's SYN had one
   * - SYN to S (P2, P5)
     - onward to S
     - SYN
     - C.END - 1, which is ISN(C)
     - 0
     - min(C.MAXWIN >> C.SCALE, 65,535), which is the cookie ACK's WIN in P2
     - MSS = PX_MSS[MSSC]; window scale CWS unless CWS is 15
   * - RST (P3, row 9)
     - back to C
     - RST
     - the packet's ACK
     - 0
     - 0
     - none
   * - ACK to S (P8, P11)
     - back to S
     - ACK
     - C.END
     - SEQ + 1
     - min(C.MAXWIN >> C.SCALE, 65,535)
     - none
   * - Window update to C (P8, P11)
     - onward to C
     - ACK
     - SEQ - DELTA + 1, with DELTA after P8
     - C.END
     - WIN >> PX_ADV.WSCALE when CWS is not 15, else WIN
     - none
   * - RST to C (P9)
     - onward to C
     - RST
     - DELTA + 1
     - 0
     - 0
     - none

C.END, C.MAXWIN and C.SCALE are the fields of C's window record as the
entry holds them before the packet. In P2 they are the values that the
new entry gets. PX_ADV.WSCALE above 14 acts as 14. The descriptor's
numbers that a kind does not send are zero, and a frame without options
has MSS 0 and WS 15 in it. The resend compare of P5 takes PX_RESEND as
an unsigned number, so a negative (int32)(now - SENT) is never due.

Every frame is built from the trigger's first beat and its key:

* Ethernet: for a frame back toward the sender, the destination MAC is
  the trigger's source MAC and the source MAC its destination MAC; for a
  frame onward, both as in the trigger.
* VLAN tags: the trigger's tags (0, 1 or 2, four bytes each), copied as
  they are, in order.
* EtherType 0x0800 or 0x86DD, the trigger's family.
* IPv4: 0x45, TOS 0, total length, identification 0, flags and offset
  0x4000 (DF), TTL from PX_HOPS.TTL, protocol 6, header checksum, source
  and destination addresses. IPv6: 0x60000000, payload length, next
  header 6, hop limit from PX_HOPS.HOP_LIMIT, source and destination
  addresses. No IPv4 options and no IPv6 extension headers.
* TCP: source and destination ports, SEQ, ACK, data offset (5 plus the
  option words) in the high four bits of byte 12 and zero below it,
  flags in byte 13, window, checksum over the pseudo-header and the
  segment, urgent pointer 0, options.
* Options, in this order: MSS (2, 4, value), then when a window scale is
  sent NOP (1) and window scale (3, 3, shift). The options take 4 or 8
  bytes.
* Addresses and ports: for a frame back toward the sender, the trigger's
  destination address and port are the source and its source the
  destination; for a frame onward, as in the trigger.
* Zero padding after the segment up to 60 bytes, not counted in the IP
  lengths. No frame check sequence.

A frame takes one beat, or two when it is longer than 64 bytes, with
``tkeep`` contiguous from byte 0, ``tlast`` on its last beat and ``tuser``
0.

The TTL and hop limit are those of PX_HOPS when the output builds the
frame, which is after its trigger has passed the flow table, so a write
to PX_HOPS can reach frames that were already queued. A TCP checksum that
comes out as zero is sent as 0x0000.

Output merge and link meter
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each output queues up to eight generated frames. A frame joins its
output's queue 3 cycles before its trigger's first beat reaches the end
of the delay line, and holds its place, while it is built, until its own
first beat goes out. A frame whose output's queue holds eight frames when
it would join is dropped and counts in GEN_DROP of that output. A queue
seen at cycle c holds the frames that joined before c, less those whose
first beat went out at or before c, and port 0's frame joins ahead of port
1's in the same cycle. Frames leave an output in the order their
triggers' first beats reached the end of the delay line, port 0's trigger
first when both came in one cycle.

A generated frame of n beats starts at cycle t only when all of these
hold, and its beats then leave in cycles t to t + n - 1:

* no frame of the output's own port is open at t, that is every frame
  whose first beat left the delay line before t, forwarded or dropped,
  had its last beat leave before t;
* no beat of the port's delay line leaves in cycles t to t + n - 1,
  whether it is forwarded or dropped;
* the output's link meter, in whole bytes, is below LINK_SLACK. The
  meter compared is the value in cycle t, which holds the bytes of
  cycles up to t - 1 and none of the frame's own.

A frame at the head of its queue waits for at most seven cycles in which
all of these hold.

The link meter M of an output counts bytes in units of 1/256. In every
cycle M becomes min(2^32 - 1, max(0, M - LINK_RATE)) + 256 x b, where b
is the number of bytes that the output sends in that cycle (the ones in
``tkeep``), plus 24 on a ``tlast`` beat for the preamble, frame check
sequence and inter-frame gap. LINK_RATE is in 1/256 bytes per cycle,
and its reset value 0x1BC7 is 100 Gb/s at 450 MHz. Forwarded beats are never delayed,
so M can exceed LINK_SLACK, and then no generated frame starts until M
has drained below it. A frame that has started is sent whole. GEN_SENT
of the output counts its generated frames. A write to LINK_RATE or
LINK_SLACK takes effect within two cycles.

Translation
~~~~~~~~~~~

A forwarded packet whose number P12 translates leaves with the four
bytes of the translated field (TCP header bytes 4..7 for SEQ, 8..11 for
ACK) replaced by the new value in network order, and the TCP checksum
(bytes 16..17) replaced by the incremental update of Computation of the
Internet Checksum via Incremental Update, section 3: HC' = ~(~HC + ~m +
m') in one's-complement arithmetic over the two 16-bit halves of the old
value m and the new value m'. No other byte changes, and the beats keep
their cycles. A packet with an exception class, a dropped packet and a
packet of an entry without PXY are never changed.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x500 + 4j
     - PX_KEY[j], j = 0 to 3
     - RW
     - 0
     - Staged key
   * - 0x510
     - PX_KEY_APPLY
     - WO
     -
     - Any write applies the staged key
   * - 0x514
     - PX_STATUS
     - RO
     - 0
     - [0] KEY0_VALID, [1] KEY1_VALID, [2] CURRENT slot
   * - 0x520 + 4i
     - PX_MSS[i], i = 0 to 3
     - RW
     - 536, 1220, 1440, 1460
     - [15:0] MSS of class i
   * - 0x530
     - PX_ADV
     - RW
     - 0x0007_05B4
     - [15:0] MSS and [19:16] window scale advertised to clients
   * - 0x534
     - PX_HOPS
     - RW
     - 0x4040
     - [7:0] TTL, [15:8] hop limit of generated frames
   * - 0x538
     - PX_RST_GAP
     - RW
     - 450
     - [15:0] slot cycles from one cookie RST to the next
   * - 0x53C
     - PX_RESEND
     - RW
     - 1,000,000
     - Microseconds from one SYN to S to its resend
   * - 0x540 + 8o
     - LINK_RATE[o], o = 0, 1
     - RW
     - 0x1BC7
     - [15:0] drain of output o's link meter, 1/256 bytes per cycle
   * - 0x544 + 8o
     - LINK_SLACK[o], o = 0, 1
     - RW
     - 1,536
     - [15:0] meter level in bytes below which a generated frame may start
   * - 0x064
     - TIMEOUT[9]
     - RW
     - 5,000,000
     - Timeout of PROXY_SYN_SENT in microseconds

A cookie RST (P3, and row 9 with a valid cookie) is sent when no cookie
RST has been sent since reset or when at least PX_RST_GAP cycles lie
between the slot cycle of the last one sent and its own. Otherwise it is
suppressed and counted in PX_RST_SUPP only, not in PX_RST_SENT.
PX_RST_GAP = 0 sends every one. The RST of P9 is
not limited.

Statistics
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Index
     - Statistic
     - Counts
   * - 16
     - COOKIE_SENT
     - COOKIE frames decided (P1)
   * - 17
     - COOKIE_VALID
     - Valid cookie ACKs that created an entry (P2)
   * - 18
     - COOKIE_BAD
     - Invalid cookie ACKs under PROXY (P3)
   * - 19
     - PX_RST_SENT
     - RSTs with a descriptor (P3 and row 9 with a valid cookie when the RST gap lets them through, P9)
   * - 20
     - PX_RST_SUPP
     - Cookie RSTs suppressed by PX_RST_GAP
   * - 21
     - PX_ESTAB
     - Proxied connections established (P8)
   * - 22
     - WS_MISMATCH
     - Server packets of P8 whose window scale differs from PX_ADV.WSCALE
   * - 23, 24
     - GEN_SENT0, GEN_SENT1
     - Generated frames sent on each output
   * - 25, 26
     - GEN_DROP0, GEN_DROP1
     - Generated frames dropped at each output's full queue

Requests that meet
~~~~~~~~~~~~~~~~~~

* A host insert, delete, query or flush and a packet of the same flow
  are ordered by their slots, as for any entry. A host insert that lands
  between P2 and P8 keeps the proxy fields, and the rows of the state it
  wrote apply.
* A commit between P1 and P2 changes the action that the cookie ACK
  meets. Under CREATE or CHECK the client gets the RST of row 9, under
  ALLOW and DENY nothing is generated.
* A commit between P2 and P8 changes nothing for the entry's own
  packets, because P5 to P12 apply under every action but DENY.
* A key apply and a cookie ACK meet at the slot: the ACK is checked
  against the keys in force at its slot cycle. Two applies between a SYN
  and its ACK replace the key that made the cookie, and the ACK gets P3.
* A PX_MSS write and a lone SYN or a cookie ACK meet at the slot as well.
  The MSS class of the SYN's cookie (P1) and the MSS option of the SYN
  to S that the ACK makes (P2) use PX_MSS as it is at the packet's slot
  cycle. A resent SYN (P5) uses PX_MSS as it is when its trigger passes
  the flow table.
* Two frames that both outputs' triggers queue in one cycle to one
  output go in port order.

Registers
---------

The AXI4-Lite port has a 12-bit byte address and 32-bit data. AW and W
may arrive in either order or together. One write and one read are
handled at a time, and a new transfer is accepted in the cycle after a
response handshake. A write with a partial strobe, an access to an
unmapped address and a refused access give SLVERR, and such a read
returns 0. A write to a read-only register is ignored and answered
with OKAY, and a read of a write-only register returns 0 with OKAY. A
read and a write of one register in the same cycle return the old value
to the read. Some writes stall, as stated below, by delaying their
response.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x41524431
     -
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     -
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [1] COMMIT_PENDING, [2] ACTIVE_EPOCH, [3] POLICY_VALID of the active bank, [5:4] POLICY_GEN of the active bank, [6] REVAL_BUSY, [7] FLUSH_BUSY, [8] CMD_FULL, [9] CPL_VALID, [10] TBL_BUSY, [11] CNT_BUSY
   * - 0x00C
     - CTRL
     - RW
     - 1
     - [0] LOG_ENABLE
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] CMD_DONE, [1] COMMIT_DONE, [2] LOG_OVERFLOW, [3] KEY_OVERRUN, [4] COLLISION, [5] CMD_ERROR
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits
   * - 0x018
     - TIME
     - RO
     - 0
     - Microsecond time
   * - 0x01C
     - SALT0
     - RW
     - 0x9E3779B9
     - Hash salt of tables 0 and 1; writable until the first command push after reset, refused later
   * - 0x020
     - SALT1
     - RW
     - 0x7F4A7C15
     - Hash salt of tables 2 and 3; writable until the first command push after reset, refused later
   * - 0x024
     - DEFAULT_ACTION
     - RW
     - 0
     - [2:0] action when no rule matches
   * - 0x028
     - NOPOLICY_ACTION
     - RW
     - 0
     - [0] forward while the stamped bank has no valid policy
   * - 0x02C
     - COLLISION_ACTION
     - RW
     - 0
     - [0] forward without an entry when no way is free
   * - 0x030
     - EXC_ACTION
     - RW
     - 0
     - [15:0] forward packets of exception class c when bit c is set
   * - 0x040 + 4i
     - TIMEOUT[i], i = 0 to 9
     - RW
     - see below
     - Timeout of state i + 1 in microseconds, 1,000 to 3,600,000,000, other values refused
   * - 0x080
     - TBL_SEL
     - RW
     - 0
     - [3:0] table id, [8] bank
   * - 0x084
     - TBL_ADDR
     - RW
     - 0
     - [16:0] entry address
   * - 0x088
     - TBL_COUNT
     - RW
     - 1
     - [17:0] entries written by the next write command (0 counts as 1)
   * - 0x08C
     - TBL_CMD
     - WO
     -
     - 1 writes the staged entry to TBL_COUNT entries from TBL_ADDR, 2 reads entry TBL_ADDR into the staging words
   * - 0x100 + 4j
     - TBL_DATA[j], j = 0 to 63
     - RW
     - 0
     - Staged entry, bit k in word k / 32
   * - 0x200 + 4j
     - OVL_DATA[j], j = 0 to 11
     - RW
     - 0
     - Staged overlay rule
   * - 0x230
     - OVL_CMD
     - WO
     -
     - [7:0] slot, [8] 0 sets the staged rule, 1 reads the slot into the staging words (a slot never written reads back with VALID 0 and its other fields undefined); in a build with fewer overlay rules, a slot at or above their count is refused and nothing changes
   * - 0x300 + 4j
     - CMD_DATA[j], j = 0 to 12
     - RW
     - 0
     - Command arguments
   * - 0x340
     - CMD_PUSH
     - WO
     -
     - [3:0] opcode; pushes the command, refused when the command FIFO is full
   * - 0x350
     - CPL_COUNT
     - RO
     - 0
     - [3:0] completions waiting
   * - 0x354
     - CPL_POP
     - WO
     -
     - Removes the head completion
   * - 0x360 + 4j
     - CPL_DATA[j], j = 0 to 4
     - RO
     - 0
     - Head completion, zero when none
   * - 0x380
     - CNT_RULE
     - RW
     - 0
     - [12:0] takes a snapshot of the rule's counters; stalls until taken; above 4,351 refused, and at or above the counter count in a build with fewer counters
   * - 0x384 to 0x390
     - CNT_PKT_LO, CNT_PKT_HI, CNT_BYTE_LO, CNT_BYTE_HI
     - RO
     - 0
     - Snapshot
   * - 0x400 + 4i
     - STAT[i], i = 0 to 26
     - RO, a write clears
     - 0
     - Statistics counters, 32 bits, wrapping

The timeout registers reset to 120,000,000 (SYN_SENT), 60,000,000
(SYN_RECV), 3,600,000,000 (ESTABLISHED), 120,000,000 (CLOSING),
10,000,000 (CLOSED), 30,000,000 (UDP_NEW), 120,000,000 (UDP_REPLIED),
30,000,000 (ICMP_NEW), 30,000,000 (ICMP_REPLIED) and 5,000,000
(PROXY_SYN_SENT).

.. list-table::
   :header-rows: 1

   * - Index
     - Statistic
     - Counts
   * - 0, 1
     - RX0, RX1
     - Packets entering each port
   * - 2, 3
     - FWD0, FWD1
     - Packets forwarded
   * - 4, 5
     - DROP0, DROP1
     - Packets dropped
   * - 6, 7
     - MACERR0, MACERR1
     - Last beats with the MAC error bit
   * - 8, 9
     - OVERRUN0, OVERRUN1
     - Keys that found their FIFO full
   * - 10
     - EXCEPTION
     - Packets with an exception class
   * - 11
     - COLLISION
     - Creates that found no free way
   * - 12
     - OUT_OF_STATE
     - Packets the state machine rejected
   * - 13
     - LOG_DROP
     - Log records discarded, two in one cycle when both ports discard
   * - 14
     - INSERT
     - Entries created by packets or host inserts
   * - 15
     - REMOVE
     - Entries taken out of the flow table, as listed below

REMOVE counts entries, not operations. An in-window RST, a packet that
fails revalidation and a FLOW_DELETE that finds its key each add one. A
scanner step adds every expired or flushed entry that it reclaims, from
0 to 32 (the four buckets of its index, 8 ways each). An insert that
reuses the way of an expired or flushed entry that the scanner has not
reclaimed yet adds nothing to REMOVE, and that entry is never counted
later.

Every event is counted, however many meet in one cycle. A write that
clears a statistic sets it to the number of events of the write's own
cycle.

Table window
~~~~~~~~~~~~

To write a table, stage the entry in TBL_DATA, select the table and bank
in TBL_SEL, set TBL_ADDR and TBL_COUNT, and write 1 to TBL_CMD. The
window is then busy (STATUS.TBL_BUSY) until every entry is written, one
per cycle at most in address order. A write to TBL_SEL, TBL_ADDR,
TBL_COUNT, TBL_CMD or TBL_DATA while the window is busy stalls until it
is idle, so you can issue writes back to back without polling. A write
command is refused (SLVERR, nothing written) when the bank is the active
bank, while COMMIT_PENDING is set, when the table id is above 14, or when
the entries do not fit the table. A read command is refused only for a
bad table id or address, and TBL_CMD values other than 1 and 2 are
refused too. A refused command leaves the staging words as they were.
You can read either bank at any time, and reads of the active bank use
cycles that the packets leave free. A read of TBL_DATA
does not wait for a read command, so poll TBL_BUSY, or issue a window
write, which stalls, before you read the result. The staging words reset
to zero.

Commands and completions
~~~~~~~~~~~~~~~~~~~~~~~~

Stage the arguments in CMD_DATA and write the opcode to CMD_PUSH.
Commands execute one after another in push order, and each produces
exactly one completion in that order. A command does not start while
the completion FIFO (8 deep) is full, and flow commands wait for
INIT_DONE.

.. list-table::
   :header-rows: 1

   * - Word
     - Fields
   * - 0 to 3
     - Source address, word 0 holding bits 31..0 (an IPv4 address is in word 3)
   * - 4 to 7
     - Destination address
   * - 8
     - [15:0] source port, [31:16] destination port
   * - 9
     - [7:0] protocol, [8] family (1 for IPv6)
   * - 10
     - [3:0] state
   * - 11
     - Timeout in microseconds
   * - 12
     - [12:0] rule id, [16] REVALIDATE, [17] ALL

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
   * - 1
     - COMMIT (REVALIDATE)
   * - 2
     - FLOW_INSERT (key, state, timeout, rule)
   * - 3
     - FLOW_QUERY (key)
   * - 4
     - FLOW_DELETE (key)
   * - 5
     - FLOW_FLUSH (rule)
   * - 6
     - CNT_CLEAR (rule, or every rule with ALL)

Any other opcode completes with BAD_CMD. A CNT_CLEAR of a rule id above
4,351 without ALL completes with BAD_CMD, and so does one at or above
the counter count of a build with fewer counters. CPL_POP with no
completion waiting does nothing. Completions of COMMIT, FLOW_FLUSH,
CNT_CLEAR and any other opcode carry zero in words 1 to 4. CNT_CLEAR,
like a CNT_RULE snapshot, waits for the counters' sweep after reset. A
completion holds the status in word 0 bits 3..0, the opcode in bits 7..4
and the command's sequence number in bits 15..8, which is the number of
earlier pushes since reset, modulo 256, so the first push is 0. Word 1
holds the state, word 2 the age in microseconds, word 3 the rule id and
word 4 the timeout.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
   * - DONE
     - 0
   * - NOT_FOUND
     - 1
   * - EXISTS
     - 2
   * - TABLE_FULL
     - 3
   * - BUSY
     - 4
   * - BAD_CMD
     - 5
   * - REFUSED
     - 6

Commit
~~~~~~

Pushing a COMMIT sets COMMIT_PENDING at once, and from then until the
commit completes every table write command is refused. This keeps a
write posted behind the commit out of the bank that the commit makes
live. A table write command accepted before the push still finishes,
because the commit first waits for the window to be idle. In command
order the commit waits for INIT_DONE and, with
REVALIDATE, for the previous revalidation sweep to finish. It then sets
the shadow bank's policy-valid bit and generation, flips the active
epoch between two slots, starts a revalidation sweep when asked, waits
until every operation stamped with the old bank has passed the flow
table (48 cycles after the flip), and completes with DONE and the COMMIT_DONE interrupt. A commit
copies no tables, so afterwards the former active bank is the shadow
bank and still holds the old policy.

Counters
~~~~~~~~

Rule ids 0 to 4,351 have a 64-bit packet counter and a 64-bit byte
counter. Every packet whose verdict carries the rule id is counted,
forwarded or dropped, when its last beat leaves, with its frame length
in bytes. A frame of 4 GiB or more adds its length modulo 2^32.
A CNT_RULE snapshot includes every packet whose last beat
left before the write was accepted, and a packet leaving during the
write is included wholly or not at all. A CNT_CLEAR with ALL sweeps
every counter in at least 4,352 cycles, and a packet leaving during the
sweep may or may not be counted. A CNT_CLEAR and a packet of the
same rule meet in either order, and the packet is counted wholly before
or after the clear.

Log
---

With CTRL.LOG_ENABLE set, every dropped packet yields one record on
``m_axis_log``: a metadata beat, then the packet's first two beats (or
its only beat) with their ``tkeep``, and ``tlast`` on the record's last
beat.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31..0
     - Microsecond time at which the packet's first beat left the delay line
   * - 32
     - Port
   * - 45..33
     - Rule id
   * - 49..46
     - Reason
   * - 50
     - Forward bit (0)
   * - 54..51
     - Flow state after the packet, 0 when the packet had no flow access or left no entry of its key
   * - 70..55
     - Frame length in bytes
   * - 77..71
     - PSEQ

The other bits are zero and the metadata beat's ``tkeep`` is all ones.
The frame length saturates at 65,535. Each port holds up to 16 records,
and a record that finds its port's store full when the packet's first
beat leaves is discarded whole and counted (LOG_DROP, LOG_OVERFLOW
interrupt). A record is held from that first beat until its last beat is
taken from ``m_axis_log``. A record whose last beat is taken in the cycle
that a packet's first beat leaves still counts in that cycle. With
``m_axis_log_tready`` low from before the first drop, a port therefore
keeps exactly its first 16 records.
Records of one port keep packet order, and records of the two ports
interleave in any order but never inside a record.

.. list-table::
   :header-rows: 1

   * - Reason
     - Code
   * - FWD_RULE
     - 0
   * - FWD_FLOW
     - 1
   * - FWD_STATELESS
     - 2
   * - DENY_RULE
     - 3
   * - EXCEPTION
     - 4
   * - NO_POLICY
     - 5
   * - NO_ENTRY
     - 6
   * - OUT_OF_STATE
     - 7
   * - COLLISION
     - 8
   * - OVERRUN
     - 9
   * - REVALIDATE
     - 10
   * - DEFAULT
     - 11
   * - PROXY
     - 12
   * - COOKIE
     - 13

Interrupts
----------

``irq`` is a register that follows IRQ_STATUS & IRQ_ENABLE one cycle
later. An event in the same cycle as a write that clears its status bit
leaves the bit set. CMD_DONE
is set when a completion is queued, COMMIT_DONE when a commit completes,
LOG_OVERFLOW when a record is discarded, KEY_OVERRUN and COLLISION with
their statistics, and CMD_ERROR when a completion carries BAD_CMD,
TABLE_FULL, BUSY or REFUSED.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Behaviour
   * - Malformed, truncated or late header
     - Exception class, EXC_ACTION decides, counted
   * - Key FIFO full
     - Drop with reason OVERRUN, counted, interrupt
   * - No free way for a create
     - COLLISION_ACTION decides, counted, interrupt
   * - Packet out of state or window
     - Drop, counted
   * - Log FIFO full
     - Record discarded, counted, interrupt
   * - Host command error
     - Completion status, interrupt
   * - Unmapped or refused AXI4-Lite access
     - SLVERR
   * - MAC error bit
     - Passed through on its beat and counted, MAC_ERROR class when known by cycle n + 15
