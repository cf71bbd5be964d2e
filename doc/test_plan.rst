Test plan and coverage
======================

Ardabil-SPC is verified by unit testbenches of the units that are hardest
to reach from the ports, and by a top-level testbench that drives both
packet ports and the control port against the C reference model. This plan
maps every feature of the interface specification and every row of the
design review to the tests that exercise it and to the cover points that
show that the case took place. ``make coverage`` measures line and branch
coverage of the shipped RTL over those tests and checks every cover point
named here.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it drives
   * - ``prims``, ``prims_macros``
     - RAM and FIFO wrappers, with behavioural RAMs and with the macro models
   * - ``parse``
     - Parser scenarios ``forms``, ``late``, ``rate``, ``random``, ``fuzz``
       and a reset in mid-frame, against the model's key decoder. The TCP
       fields of the SYN proxy (MSS, MSSOK, CSUM, L4OFF, NVLAN) are also
       compared with the TCP header that scapy finds in each frame, with
       the class, protocol and fragment bit taken from the model. While
       the model's keys end before these fields, scapy's reading is their
       only reference
   * - ``parse_options``
     - TCP option walk alone, with 22 named option lists (an MSS option
       behind others or in the last four header bytes, an MSS option of
       another length, EOL and NOP, an option or a kind byte at the header
       end, lengths 0 and 1, a window scale of another length or above 14,
       the last option winning) and 20,000 random lists cut at a random
       data offset. The expected fields come from the option rules of the
       parser section, worked out by the vector script
   * - ``label``, ``label_model``, ``rfc``
     - Address labels in the modes ``v4``, ``v6``, ``mixed``, ``nested``,
       ``disjoint`` and ``wild``, node images from the table compiler, and
       the RFC phases on random rule sets
   * - ``slotvd``, ``slotvd_macros``
     - Slot rotation, key queues, delay lines, verdict rings, counters and
       the log
   * - ``resp``, ``resp_4state``
     - Frame builder: 3,000 requests of every kind and frame, both
       families, 0 to 2 VLAN tags, with and without window scale, numbers
       whose checksum sums carry or come to zero, a back-to-back burst,
       random gaps and merge stalls, and a reset in mid-traffic. Frames are
       compared byte by byte with scapy's, and their checksums are checked
       again by a C function of the testbench. ``resp_4state`` runs the
       same testbench in the four-state simulator from random start values
   * - ``vdgen``, ``vdgen_macros``, ``vdgen_builder``
     - Verdict unit alone: descriptor pops on the mark, generated-frame
       queues with drops at eight frames and two pushes in one cycle, the
       output merge around forwarded and dropped frames and gaps inside
       them, the link meter at a slow rate, under single-beat forwarded
       packets above the rate, at zero rate and at zero slack,
       and the translation rewrite with fields across beat boundaries. The
       first two use a stand-in frame builder whose frames are compared
       whole, ``vdgen_builder`` the real one, whose frames are checked for
       their Ethernet header, EtherType and sequence number
   * - ``ovlctl``
     - Overlay and control port: reset values, refusals, back-to-back
       accesses, table window, overlay set and read back, overlay writes
       under traffic, commands, commit, statistics and interrupts, counters,
       reset in mid-transfer
   * - ``cookie``, ``cookie_4state``
     - Cookie unit against the cookie model: SYNs and ACKs of both
       families before any key, with keys applied beside operations and
       in adjacent cycles, cookies of the current and the previous step
       and key, stale, early and damaged cookies, cookies of the keys
       held before a reset, MSS class edges with PX_MSS written under
       traffic, and resets in mid-traffic with an operation in the first
       cycle after each. Eleven cookies of both families are also
       checked against known answers that were worked out from the cookie
       format and message layout with a SipHash-2-4 apart from the model,
       among them the step before, a stale step, the wrap from step 63 to
       0 and an ACK under the older key. The four-state run is shorter and
       starts from unknown register values
   * - ``ftab``
     - Flow table and state machine, sequences ``basic``, ``random``,
       ``adjacent``, ``bucket``, ``wrap``, ``host``, ``flush``,
       ``flush_near``, ``expiry``, ``scan``, ``reset``, ``after_reset`` and
       ``short``. ``flush_near`` answers a flow one to four operations
       behind a write of its entry, on both sides of a flush of its rule,
       so that each stage's flush test of the written entry is used. The
       random traffic of ``random``, ``short`` and ``reset`` includes proxied
       flows under PROXY rules with cookie keys applied beside it, and
       ``random`` and ``short`` fail when a row of the SYN proxy's exchange
       or the RST of row 9 is never reached
   * - ``ftab-quick``
     - The same testbench with the sequences ``basic``, ``adjacent``,
       ``bucket``, ``wrap``, ``host`` and ``short``, built without C++
       optimization for the mutation flow
   * - ``ftab_wrap``
     - The same testbench with the microsecond time starting shortly
       before its wrap to 0. ``time_edges`` sends SYN+ACKs in the last
       microsecond and the originator's ACKs in the first, 2 to 33 cycles
       apart. It checks entries with timeouts of 1,000 and 3,000 us in the
       last microsecond before they expire and the first after, at the
       wrap and about 1 ms after it, holds timeouts of 2^31 - 1 to
       3,600,000,000 us across the wrap, and puts scanner steps on both
       sides of it. The sequences ``expiry``, ``scan``, ``adjacent``, ``bucket``, ``host``,
       ``flush`` and ``random`` run again with the wrap inside them
   * - ``ftab_proxy_free``
     - The same testbench with the proxied flows' packets on either port
       and in any order that the slot rotation allows, at a fixed seed
   * - ``ftab_smoke``, ``ftab_age``
     - Flow-table smoke test in the full layout and at 2 buckets by 2 ways,
       and the time base and sweep tracking of ``ard_age``
   * - ``smoke``, ``reset``, ``flows``, ``rules``, ``handshake``, ``rate``,
       ``commit``, ``overlay``, ``refuse``, ``flood``, ``ageing``
     - Top-level tests against the reference model. ``rate`` ends with
       6,000 frames per port at line rate (two thirds of 60 bytes, then
       mixed sizes) while flow inserts, queries, deletes and flushes,
       counter reads and clears, shadow table writes, commits with and
       without ARD_REVALIDATE and overlay writes run back to back
   * - ``overrun``
     - Minimum-size frames back to back on both ports at once, so that both
       key FIFOs fill and keys are dropped with reason OVERRUN. Each
       packet's reason is checked against the slot rule of the
       specification as well as the model, then line rate follows with no
       overrun
   * - ``cntsweep``
     - A CNT_CLEAR of every rule under traffic on both ports, with two of
       the rules in overlay slots 128 and 255 so that the sweep reaches
       them late. Each count must lie between the packets that left after
       the completion and those that left after the push, in whole packets,
       and later packets must add as in the model
   * - ``reset_state``
     - A reset with nothing in flight once flows, counters and statistics
       hold state. A read and a beat come in cycle 1, every register
       returns to its reset value, and after INIT_DONE the counters read
       zero and the flow is gone. Then a reset while records wait behind
       a low ``m_axis_log_tready``, a table fill runs and a commit and a
       query wait behind it. A window write in cycle 1 must be taken at
       once, no completion may appear, and only records of packets sent
       after the reset may come out
   * - ``reduced_window``
     - A second build of the top-level testbench with the table sizes of
       the layout (``REDUCED_PARAMS``), whose model has the same flow-table
       size and shorter init sweeps. T1 of bank 1 first has entry 15
       written with 0x1111 and then refused 0x2222. Every table is then
       taken through both banks, bank 1 as the shadow bank before the
       commit and bank 0 after it. In the shadow bank a fill that ends at
       the last entry and a write of the last entry are taken, and writes
       of two entries from the last, from three before the end past it,
       at the first entry past the end (count 1 and 0), at the depth plus
       the last entry, at the largest address and of one entry more than
       the table are refused. Each entry written and a sentinel in entry 0
       read back unchanged in every word. Reads at those addresses past
       the end are refused and leave the staging words. In the active bank
       every write is refused, the last entry reads back (the policy's
       entry after the commit), and reads past the end are refused. A
       write whose address and count carry past 18 bits is refused. An
       overlay write and read at index 16, 17 and 255 are refused, leaving
       the staging words and the slot the index wraps to, before slots 1
       and 15 take rules. CNT_RULE and CNT_CLEAR of rule 63 are taken, and
       64, 67, 4,351, 4,352, 4,354 and 8,191 are refused with the
       snapshot and counters kept, while a CNT_CLEAR with ALL clears every
       counter whatever its rule field holds. FLOW_FLUSH removes the host
       entries of rules 4,351 and 64 and refuses 4,352 and 8,191, leaving
       those of rules 63 and 256. A policy of four rules with wildcard
       addresses, whose indices all fit 16 entries, classifies 30 ICMP
       echo replies and protocol-0 packets, and the counters of rules 0 to
       3 and 63 follow the model
   * - ``reduced_smoke``
     - The ``smoke`` test on the same build
   * - ``reset_short1``, ``reset_short2``, ``reset_short3``
     - A power-up reset of 1, 2 or 3 edges from random flop state, with
       every assertion on. A frame on each port and a read or a write come
       in cycle 1, and every register must read its reset value. Traffic
       is then checked against the model with its statistics and counters,
       and a flow entry must be found. ``reset_short1`` loads a policy
       first and takes a flow that the traffic created. The others keep
       the no-policy action, which the write in cycle 1 sets to forward,
       and insert a host entry. Resets of 1, 2 and 3 cycles in
       mid-traffic follow, each with the same access in cycle 1 and
       checked traffic after it, and the entry from before each reset
       must be gone
   * - ``bigframe``
     - On each port a frame of just over 16 MiB to an allow rule and one
       to a deny rule, amid ordinary frames on both ports, then frames of
       65,534, 65,535 and 65,536 bytes. The long frames end in a partial
       beat and have idle cycles inside. Both rules' packet and byte
       counters must equal the model's while the long frames pass and
       after them, and the model's must equal the lengths sent. Every
       forwarded beat is checked at entry + L, and every dropped frame of
       64 KiB or more must leave a log record, whose length saturates at
       65,535
   * - ``byte_count``
     - Every length from 60 to 191 bytes on each port, one frame of 4 to
       24 beats for each last-beat size, and jumbo frames of 9,000, 9,153
       and 9,216 bytes, so that every last-beat size from 1 to 64 bytes
       comes in frames of two beats and more, and sizes 60 to 64 also in
       frames of one beat. The frames are sent
       grouped by last-beat size at line rate, then shuffled with idle
       cycles before and inside them, then as frames of 65,598 and 65,599
       bytes. Each port and last-beat size has its own rule, and port 0
       denies the odd sizes and port 1 the even ones. Pairs of frames of
       one length then enter both ports in the same cycle, to a rule per
       size that both ports share. Every rule's packet and byte counters
       must equal the model's and the sum of the lengths sent, every
       packet must get the rule and verdict that the test planned, and
       every dropped frame must leave a log record equal to the model's,
       with a record for every last-beat size. Last, one round per
       last-beat size sets each output's link meter, with LINK_RATE at 0,
       to a forwarded frame with that last-beat size plus 24 bytes, and a
       SYN on the other port queues a cookie behind it. The cookie must wait while
       LINK_SLACK equals the meter and start within the wait bound once
       LINK_SLACK is one byte higher. The rules sit in overlay slots of
       priority 0, which win over any RFC result, and the bank is
       committed without RFC tables, because loading them takes about
       400,000 cycles
   * - ``review_*``
     - Top-level cases written for the design review rows, from the case
       scripts of the same name in ``dv/tests/cases``
   * - ``review_cplwords``
     - Reads of the four write-only registers, then every completion word
       of inserts refused with BAD_CMD, an unknown opcode, a flush of a
       rule above 4,351, a new and a repeated insert, a delete and a query
       that misses, compared with the model and with the value that the
       specification gives
   * - ``review_tblread``
     - Two refused read commands (past the end of phase 1, table id 15),
       which must leave the staging words on the design and the model,
       then table read commands on both banks while both ports run at line
       rate. Every entry that a packet key reads in the active bank (label
       nodes along both lanes, phase 0 classes, crosses and class counts)
       and patterns written to the first and last entries of eleven tables
       of the shadow bank must read back as the model holds them, and every
       packet must keep its verdict
   * - ``review_stats``
     - Statistics events that meet in one cycle: log records of both
       ports discarded in the same cycle while ``m_axis_log_tready`` is
       held low, pair by pair and then in every cycle of a 30-cycle burst,
       with exactly 16 records kept by each port, REMOVE after one scanner step reclaims several expired entries of
       one bucket index, after an insert into the way of an expired entry
       and after a flush of several entries at one index, and clears of
       LOG_DROP accepted from 8 cycles before to 11 cycles after two
       discards in one cycle

SYN proxy tests
---------------

The proxy tests share one runner. Each reads a capture that
``dv/tests/cases/proxy.py`` writes with scapy, in which command frames
(EtherType 0x88B5, never sent) load rule sets, commit, apply keys, write
registers, wait, flush, insert, query, reset and check statistics
between runs of traffic. Every capture writes the registers that the
frames depend on through the host calls, PX_MSS, PX_ADV and PX_HOPS
with values other than their reset values. Beside each capture the
generator writes the bytes that every input frame must leave with
(translated where the proxy rewrites it) and every frame that the block
must generate, in output order. It computes cookies with its own
SipHash-2-4 and builds the frames from the tables of the interface
specification, independently of the model.

The testbench takes every output beat that does not belong to a
delay-line packet as part of a generated frame. It compares each such
frame byte by byte and in order with the capture's predictions and, at
the end and before a reset, with the model's (``ard_gen_match_frame``),
and it checks the IPv4 header and TCP checksums of every generated frame
and every translated packet with its own sums. It recomputes each
output's link meter from the beats it sees and fails a generated frame
that starts with the meter at LINK_SLACK or above, inside a frame of the
port, or in a cycle where a delay-line beat leaves. A forwarded packet
must leave with the capture's bytes, which must equal the model's
translation. Verdict reasons are marked in the captures and checked
against the model, and the design's verdicts against the model's. In
the flood, where a full queue may drop frames, the frames seen need only
be an ordered subsequence, and GEN_SENT + GEN_DROP must equal the
predicted count.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it drives
   * - ``tb_proxy``
     - Twelve whole exchanges, IPv4 and IPv6 with 0, 1 and 2 VLAN tags and
       the client on port 0 and on port 1: SYN, cookie SYN+ACK, ACK, SYN
       to the server, its SYN+ACK, ACK to the server and window update,
       then data both ways, translated. Every other server ISN is
       0xFFFFFF00, so the delta wraps and the server's numbers cross 2^32
       in the data. Clients with and without MSS and window-scale options
       (window update shifted by PX_ADV.WSCALE or not), client data in
       the slot right after the server's SYN+ACK on four flows, and a
       retransmitted server SYN+ACK on four flows
   * - ``tb_proxy_cookie``
     - PROXY before any key (DENY), a wrong ISN, stale steps 1 and 2, a
       valid cookie of the previous step, four forged cookies, one key
       rotation between SYN and ACK (valid) and two (RST to the client),
       a cookie ACK under CHECK with a valid cookie (RST) and an invalid
       one (nothing), and the RST gap passing one RST and suppressing two
   * - ``tb_proxy_setup``
     - A lost SYN to the server, recovered by the client's retransmitted
       ACK after PX_RESEND but not before it; a flood of 240 segments of
       one flow in PROXY_SYN_SENT at line rate that re-sends the SYN once,
       with a second handshake through the same output; other server
       packets and a SYN+ACK with a wrong acknowledgment dropped; the
       client's RST and the server's RST (passed on to the client) in
       PROXY_SYN_SENT; expiry after TIMEOUT[9] of 1,000 us; and a reset
       in mid-handshake
   * - ``tb_proxy_modes``
     - A flush of the proxy rule, a host insert on a proxied flow (EXISTS,
       translation kept) and one in PROXY_SYN_SENT (BAD_CMD), commits that
       turn PROXY into ALLOW in PROXY_SYN_SENT and into CREATE after the
       cookie, revalidating commits under PROXY and CREATE with a proxied
       flow live, and a lone SYN on a CLOSED proxied entry
   * - ``tb_proxy_load``
     - 6,000 UDP frames at line rate on port 1 (60-byte frames, then
       mixed sizes) and, for as long as they run, lone 60-byte SYNs from
       random spoofed sources at 148.8 Mpps on port 0 (27,056 of them),
       with flow inserts, queries, deletes and counter reads running.
       Every forwarded first beat at exactly L, no loss but policy drops,
       the cookies on ``m_axis1`` an ordered subsequence of the predicted
       ones with GEN_SENT1 + GEN_DROP1 equal to the SYNs, the link meter
       bound, and both links busy at least 99.9 % of each phase. It prints
       the packet rate of each port and the share of cookies sent in each
       phase of port 1
   * - ``tb_proxy_mix``
     - A random walk per client through the exchange, with no capture:
       300 clients on both ports behind four PROXY rules and two CREATE
       rules, IPv4 and IPv6 with 0, 1 and 2 VLAN tags, amid allowed,
       denied and unmatched traffic. Each client sends a lone SYN, then
       a valid, forged, retransmitted or stale cookie ACK (held over two
       key applies), or goes silent. Its server answers with a SYN+ACK
       (also a wrong one and retransmitted ones), an RST, or nothing
       until TIMEOUT[9] has passed, and data, ACKs, FINs and RSTs follow
       both ways, a third of the ISNs within 3,000 of 2^32. One step in
       ten sends two segments of a flow in adjacent slots without
       waiting for the first verdict, among them a client's data right
       after the server's SYN+ACK. Host inserts (PROXY_SYN_SENT among
       them), queries, key staging and counter reads run among the
       packets, a flush of a PROXY rule runs under traffic, and key
       applies and two commits (PROXY to ALLOW and CREATE, then back with
       revalidation) run between drains. For a fifth of the run both
       ports carry filler traffic near line rate with LINK_SLACK at 256
       bytes. The clients take the cookie and every next step from the
       verdicts the model gave, and every packet, generated frame,
       statistic, rule counter and final flow state is compared with the
       model
   * - ``tb_proxy_mix_race``
     - The case that ``tb-proxy-mix-full`` found, alone: a lone SYN, then
       the cookie ACK on port 1 and the server's SYN+ACK on port 0 in one
       cycle, so that the ACK makes the entry (P2) in the slot before the
       SYN+ACK's (P8)
   * - ``tb_link_meter``
     - The start limit of the link meter to the 1/256 byte on ``m_axis1``,
       with LINK_SLACK at 100 bytes. In every round LINK_RATE is 0 while
       a 77-byte UDP frame of port 1 sets the meter to 101 bytes and a
       SYN of port 0 queues its cookie. LINK_RATE is then set to a drain
       rate and, a counted number of cycles later, back to 0, so that the
       meter holds a value that the round computes. Nine rounds at 2/256
       bytes per cycle, whose even values the limit splits the same way
       with or without its last 1/256 byte, find how many cycles later the
       second write lands than the first. Five rounds at 1/256 bytes per
       cycle then hold the meter from 1/256 byte above to 3/256 below the
       limit, one of them exactly 1/256 below. The cookie must start
       within seven cycles of the held value below the limit, and never
       while the meter is at or above it
   * - ``tb_proxy_reset``
     - Four rounds with resets of 1, 2, 3 and 8 cycles. In each round
       both LINK_SLACK registers are 0 while an IPv6 client takes its
       connection to PROXY_SYN_SENT, five more clients send lone SYNs and
       a forged cookie ACK draws an RST. Six two-beat cookies and the RST
       wait in the queue of ``m_axis1``, and the SYN to the server in
       that of ``m_axis0``. Port 0 then carries
       frames whose beats are spread over 300 cycles, and port 1 a burst
       above line rate followed by small frames with gaps. LINK_SLACK[1]
       is raised while the burst leaves, and the reset comes at the edge
       where the first cookie's first beat has left. Five cookies, the
       RST and the SYN are then queued, a forwarded frame is leaving ``m_axis0``,
       both delay lines hold packets, and every proxy register is off its
       reset value. A frame on each port and a read or a write are taken
       in cycle 1, the proxy registers read their reset values and the
       proxy statistics 0, and neither output is valid before cycle 97.
       The write lets the cycle-1 frames through, and both must start
       leaving at cycle 97. After INIT_DONE the pending connection is
       gone and the proxy rule's counters read 0. The policy and a key
       are loaded again. A forged cookie ACK must then get its RST, the
       first since the reset, and a new handshake with data both ways
       must complete with every generated frame equal to the model's
   * - ``proxy_dryrun``
     - The same captures through the model alone, without the design:
       every marked reason, statistic, flow state and command result, and
       the checksums of every predicted frame and translation

On the design with the proxy units, at seed 1, all five tests and the
dry run passed. In ``tb_proxy_load`` the design decided a cookie for
each of the 27,056 SYNs, and 26 of them (0.1 %) left on ``m_axis1``: 18
while port 1 sent 60-byte frames, none while it sent mixed sizes and 8
after it stopped. Port 1 holds the whole link of ``m_axis1`` in both
phases, so the meter stayed at LINK_SLACK or above (2,488 bytes at most)
once the first cookies had filled it, and the queue dropped the other
cookies (GEN_DROP1), as the specification requires.

``tb_proxy_mix`` passed at seeds 1, 2 and 3. Its host flow commands act on
flows with packets in flight, and a flush completes only after a full
sweep, so the test hands each command to the model as soon as the design
has accepted its push (``tb_after_push``), not after the design's
completion. Key applies, commits and LINK_SLACK writes wait for a drain,
because the specification lets them take effect anywhere within their
write. At seed 1 the 300 clients opened 515 proxied and 513 direct
connections and sent 1,383 pairs of segments of one flow in adjacent
slots, 59 connections translated numbers across 2^32, 35 cookie ACKs
came back after their entry had timed out, 8 retransmitted ACKs re-sent
the SYN to the server, and no generated frame was dropped. The run took
350 s of processor time, of which the two policy loads (836,000 cycles)
take about 140 s.

``tb_link_meter`` passed at seed 1. Its calibration rounds found that
both LINK_RATE writes of a round land the same number of cycles after
their accepts. The cookie waited through the holds at 25,601 and
25,600/256 bytes and left 6 cycles after the release, and with the
meter held at 25,599/256 bytes it left 4 cycles after the accept of the
hold write. The test relies on every LINK_RATE write with the same bus
timing landing the same number of cycles after its accept, at rates 1
and 2 alike, which the specification does not state. It took 2 minutes of processor time, nearly
all of it in the policy load (412,000 cycles).

Runs outside make test
----------------------

These runs measure targets of the requirements at counts too large for
``make test``. Each is self-checking and fails when its target is missed.
The results below are at seed 1.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Make target
     - What it runs
     - Result
   * - ``tb-rate-full``
     - The ``rate`` test with 52,000 frames per port in its loaded part
       (34,666 of 60 bytes, then 17,334 of mixed sizes), every forwarded
       beat checked at entry + L and every packet against the model
     - Met: 52,000 frames per port in 457,020 cycles with 704 host
       commands (70 or 71 of each kind), the 60-byte frames at 148.81 Mpps
       on both ports, every forwarded first beat exactly L after entry,
       no overrun, every verdict equal to the model's
   * - ``tb-proxy-load-full``
     - The ``tb_proxy_load`` test with 50,000 frames on port 1 and the
       SYNs that fill their time on port 0
     - Met: 50,000 frames on port 1 and 222,668 SYNs at 148.81 Mpps on
       port 0 over 673,310 cycles with 6,557 host commands, every
       forwarded first beat exactly L after entry, no loss but policy
       drops, every generated frame started with the meter below
       LINK_SLACK. 26 cookies (0.01 %) left on ``m_axis1``, 18 of them
       while port 1 sent 60-byte frames, and GEN_SENT1 + GEN_DROP1
       equals the 222,668 decided. It took about 6 minutes on a loaded
       machine
   * - ``tb-proxy-mix-full``
     - The ``tb_proxy_mix`` test with 1,000 clients for 4,000,000 cycles
     - Met at seed 1, in 48 minutes: 743,163 frames sent, 89,229 generated
       frames, 7,696 proxied and 10,092 direct connections and 203,829
       translated packets, every forwarded first beat at entry + L and every
       frame, verdict, statistic, rule counter and final flow state equal to
       the model's. Before the adjacent-slot fixes the same run found one
       window update to a client with SEQ 1 (see the known issues)
   * - ``tb-churn``
     - 27,852 lone SYNs under an overlay create rule fill the flow table
       to 85 %, then ``TB_CHURN_STEPS`` (100,000) steps each send an RST
       that removes a held connection and a SYN that creates a new one.
       The design's collisions are compared with the model's over the
       same packets.
     - 11 of 100,000 inserts at 85 % fell back (1.10 in 10,000, target
       below 10), the same 11 in the model
   * - ``model-placement``
     - 1,000,000 random inserts at 85 % under churn in the model, then the
       same keys placed in the chosen geometry and in two tables of 4K
       buckets by 4 ways (emptier bucket)
     - 1.76 in 10,000 for the chosen geometry, 3,069 in 10,000 for two
       tables of 4K by 4
   * - ``model-label-sizes``
     - The 24 prefix sets of ``label_model`` (six modes, four sets each,
       2,048 prefixes) compiled and measured as the 9-way search, and each
       sized as a four-stage trie at its best strides. It fails when a set
       is rejected, a file cannot be read or a set makes more than 4,097
       intervals.
     - At most 4,097 intervals, in 924,972 bits per lane and bank. The
       trie needs 515,840 to 2,623,151,276,032 entries, and at least
       6,597,069,766,656 for any 2,048 prefixes. The Labels section of the
       architecture document has the table.

``model-placement`` also runs in ``make test``.

Mutants and proofs
------------------

``make mutants`` runs every row of the mutation table against its test on
a copy of the RTL. The table holds 30 rows of the main draw and four rows
each of the cookie unit, the frame builder, the output merge with link
meter and the proxy rows. Every row that ran on the current RTL was
killed, except m17, which is waived because its equivalence proof no
longer finishes. The mutation document says which rows ran on which RTL. ``make formal`` runs the proofs of CI and
``make formal-deep`` the deeper ones outside CI, both listed in the
formal proofs document.

Running coverage
----------------

Run the tests once with coverage builds, then merge and check their data,
with::

    make COVERAGE=1 test coverage

With ``COVERAGE=1``, ``make test`` builds every Verilator test with line
and user coverage and with the cover modules of ``dv/coverage`` bound
into ``ard_top`` and its units, and every run leaves its own data file.
The tests check themselves as they do in plain builds, and the summary
is the same. ``make coverage`` then merges the data of the tests that
passed with ``verilator_coverage`` and checks the result. Run without
``COVERAGE=1``, ``make coverage`` first runs the tests with coverage
builds in a make of its own. The label tests and the top-level testbench
keep their coverage builds in ``build/unit/label-cov`` and
``build/tb-cov``, so a plain build is never taken for a coverage build.
The model's own tests and the four-state runs give no coverage. The
mutation flow starts make afresh in its copies, so its builds are plain.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Variable
     - Default
     - Use
   * - ``COVERAGE``
     - 0
     - 1 builds the Verilator tests with coverage
   * - ``COV_TESTS``
     - every test that leaves data
     - Tests whose data is merged, for a partial run
   * - ``COVERAGE_MIN``
     - 90
     - Lowest line and branch figure, in percent, of the whole RTL

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Output in ``build/coverage``
     - Contents
   * - ``report.txt``
     - Figures per file, cover points, exclusions and every point not
       reached
   * - ``merged.dat``, ``annotated/``
     - Merged data, and the sources annotated with their counts

The log of each test is ``build/results/NAME.log``, as in ``make test``.
The target fails when a test that gives data did not pass (unless it is a
known failure) or left no data, when the line or the branch figure of the
whole RTL is below 90 %, when a cover point of this plan is not hit or is
missing from the cover modules, when a cover module holds a point that
this plan does not name, when a test reaches an excluded point, or when
the report cannot be computed (a missing file, an unparsed line of the
data, an exclusion that matches nothing in a measured file, a file
without any point).

Measured coverage
-----------------

The figures below were measured by ``make COVERAGE=1 test coverage`` at
seed 1, as part of the CI command, with every test that gives data
passing. They were measured before the cover points of the cookie unit, the
frame builder, the proxy rows, the output merge and the translation were
added, and the whole command has not run since.

Those points were measured by partial runs at seed 1. ``make
COVERAGE=1 COV_TESTS="cookie resp" coverage`` hit all 23 points of the
cookie unit and the frame builder and gave 100 % of the line and branch
points of ``ard_cookie*.v`` and ``ard_resp*.v``. The report fails on
such a run, because the other units have no data. ``make COVERAGE=1
test-vdgen_builder`` hit every point of the generated-frame queues, the
merge and the translation, and ``make COVERAGE=1 test-ftab_smoke_full``
hit every proxy point except ``cp_px_p2_full`` and ``cp_px_p4``. These
two runs were read from their data files, because the report stops on a
partial run that measures ``rtl/ard_ram_1r1w.v``. The exclusion of that
file's constant functions then matches no point. The top-level proxy
tests have not run with coverage, because the coverage build of the top
testbench did not finish within ten minutes on the loaded machine and was
stopped.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Measure
     - Result
   * - Line points
     - 631 of 639 (98.7 %)
   * - Branch points
     - 769 of 772 (99.6 %)
   * - Cover points of this plan
     - 95 of 95 hit
   * - Excluded points
     - The two case defaults and the constant functions listed in
       ``exclusions.txt``

The eight line points and three branch points not reached are listed at
the end of ``report.txt``. They are not excluded, because a test could reach
each of them.

What is counted
---------------

The figures cover the shipped RTL, ``rtl/*.v``. Testbenches, the bound
checkers in ``rtl/sva`` and the RAM macro models are not counted.
Verilator 5.052 gives two kinds of points with ``--coverage-line``:

* Line points, one per block of statements, one per case item and one per
  arm of an if-else-if chain.
* Branch points, one for each arm of every plain if (an if without an else
  still has its else point) and of every ``?:``.

It has no separate branch option. Its expression coverage
(``--coverage-expr``) is not used. Points are merged by source position,
so a line counts as reached when any instance, parameter set or run
reached it. Code that the preprocessor leaves out of a build has no
points there. The RAM wrappers' macro branch is measured through
``prims_macros`` and ``slotvd_macros``.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists the points that are left out, one
row each::

    rtl/ard_ctl_cmd.v | /default: state_reg <= ST_IDLE/ | case | <reason>

The columns are the file, the lines (a number, a range, a pattern between
slashes matched against the text of the line, ``function NAME`` for the
lines of a Verilog function, or ``*``), the point kinds
(``line``, ``branch``, a point name such as ``case`` or ``else``, or
``*``) and the reason. An excluded point counts neither as reached nor as
missed. The report lists every exclusion with the number of points it
matched. An excluded point that a test reaches fails the check, because
its reason no longer holds.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Feature
     - Tests
     - Cover points
   * - Reset, ready from cycle 0, access in cycle 1, init sweeps
     - ``smoke``, ``reset``, ``reset_state``, ``reset_short1`` to
       ``reset_short3``, ``parse``, ``ovlctl``, ``ftab``
     - ``cp_commit_waits_init``
   * - Fixed latency, unchanged forwarded beats
     - ``smoke``, ``flows``, ``rate``, ``slotvd``
     - ``cp_top_both_ports_out``
   * - Ethernet, VLAN tags, IPv4 options, IPv6 extension headers, TCP
       options, UDP, ICMP and ICMPv6, fragments
     - ``parse``, ``flows``, ``rules``
     - ``cp_key_fragment``, ``cp_key_wscale``
   * - Exception classes and their actions
     - ``parse``, ``flows``, ``review_macerr``
     - ``cp_exc_mac_error``, ``cp_exc_l2_runt``, ``cp_exc_non_ip``,
       ``cp_exc_ipv4_hdr``, ``cp_exc_ipv6_hdr``, ``cp_exc_ipv6_ext``,
       ``cp_exc_l3_trunc``, ``cp_exc_l4_trunc``, ``cp_exc_tcp_hdr``,
       ``cp_exc_late``, ``cp_reason_exception``
   * - Slot rotation, key queues and overruns
     - ``slotvd``, ``rate``, ``flood``, ``overrun``
     - ``cp_keyq_depth8``, ``cp_keyq_both_depth8``, ``cp_keyq_park``,
       ``cp_keyq_overrun``, ``cp_reason_overrun``
   * - Maintenance slot and host command spacing
     - ``ftab``, ``flows``, ``ageing``
     - ``cp_slot_host_cmd``, ``cp_slot_host_held``
   * - Address labels
     - ``label``, ``label_model``, ``rules``
     - Covered by the label checker's own cover statements
   * - RFC phases, banks and class counts
     - ``rfc``, ``rules``, ``commit``
     - ``cp_commit_flip_inflight``, ``cp_commit_old_epoch_ftab``
   * - Overlay match, merge and staged writes
     - ``ovlctl``, ``overlay``, ``review_dr2``
     - ``cp_ovl_write_inflight``, ``cp_ovl_multi_match``, ``cp_ovl_wins``,
       ``cp_ovl_loses``, ``cp_ovl_default``, ``cp_reason_default``
   * - Hashes and placement in the emptiest candidate
     - ``ftab``, ``flood``, ``review_fill``, ``tb-churn``
     - ``cp_ftab_all_full``, ``cp_ftab_insert_full``,
       ``cp_reason_collision``
   * - Read-modify-write with forwarding between operations
     - ``ftab``, ``handshake``, ``rate``
     - ``cp_ftab_fwd_bucket``, ``cp_ftab_fwd_flow``,
       ``cp_ftab_fwd_two_ahead``, ``cp_ftab_syn_synack_adjacent``
   * - Verdict order
     - ``flows``, ``rules``, ``handshake``, ``ftab``
     - ``cp_reason_fwd_rule``, ``cp_reason_fwd_flow``,
       ``cp_reason_fwd_stateless``, ``cp_reason_deny_rule``,
       ``cp_reason_no_policy``, ``cp_reason_no_entry``,
       ``cp_reason_out_of_state``
   * - TCP states and window tracking, sequence wraparound
     - ``handshake``, ``ftab``, ``review_close``, ``review_window``
     - ``cp_tcp_new``, ``cp_tcp_syn_sent_retransmit``,
       ``cp_tcp_syn_sent_to_syn_recv``, ``cp_tcp_syn_sent_reset``,
       ``cp_tcp_syn_recv_to_established``, ``cp_tcp_syn_recv_to_closing``,
       ``cp_tcp_syn_recv_reset``, ``cp_tcp_established_to_closing``,
       ``cp_tcp_established_reset``, ``cp_tcp_closing_to_closed``,
       ``cp_tcp_closing_reset``, ``cp_tcp_closed_final_ack``,
       ``cp_tcp_closed_restart``, ``cp_tcp_closed_reset``,
       ``cp_tcp_out_of_state``, ``cp_tcp_seq_wrap``
   * - UDP and ICMP pseudo-states
     - ``flows``, ``ftab``, ``review_pseudo``
     - ``cp_udp_new``, ``cp_udp_replied``, ``cp_icmp_new``,
       ``cp_icmp_replied``
   * - Revalidation after a commit
     - ``commit``, ``review_reval``
     - ``cp_flow_revalidated``, ``cp_flow_revalidate_removed``,
       ``cp_reason_revalidate``, ``cp_commit_waits_reval``
   * - Scanner and expiry
     - ``ageing``, ``ftab``, ``ftab_age``, ``ftab_wrap``, ``review_idle``
     - ``cp_ftab_expired_match``, ``cp_ftab_expire_between``,
       ``cp_ftab_scan_before_hit``
   * - Flush
     - ``ftab``, ``ftab_age``, ``review_flush``
     - ``cp_slot_behind_flush``, ``cp_commit_behind_flush``
   * - Host flow commands
     - ``ftab``, ``ovlctl``, ``flows``
     - ``cp_host_insert_done``, ``cp_host_insert_exists``,
       ``cp_host_query_hit``, ``cp_host_query_miss``,
       ``cp_host_delete_hit``
   * - Registers and refused accesses
     - ``smoke``, ``ovlctl``, ``refuse``
     - ``cp_axil_write_slverr``, ``cp_axil_read_slverr``
   * - Table window
     - ``ovlctl``, ``refuse``, ``rules``, ``review_tblread``
     - ``cp_tbl_refused_commit``, ``cp_tbl_refused_active``,
       ``cp_tbl_stall``
   * - Commands and completions
     - ``ovlctl``, ``refuse``, ``review_cplwords``
     - ``cp_cmd_push_refused``, ``cp_cpl_full``, ``cp_cmd_held_cpl_full``,
       ``cp_cmd_error``
   * - Commit sequencing
     - ``commit``, ``ovlctl``, ``refuse``
     - ``cp_commit_flip_inflight``, ``cp_commit_behind_flush``,
       ``cp_commit_waits_reval``, ``cp_commit_waits_init``
   * - Per-rule counters
     - ``slotvd``, ``ovlctl``, ``flows``, ``cntsweep``, ``bigframe``,
       ``byte_count``
     - ``cp_cnt_read_update_pending``, ``cp_cnt_read_forwarded``,
       ``cp_cnt_update_forwarded``, ``cp_cnt_sweep_with_update``
   * - Drop log
     - ``slotvd``, ``flood``, ``flows``, ``bigframe``, ``byte_count``
     - ``cp_log_overflow``, ``cp_log_backpressure``,
       ``cp_top_log_with_traffic``
   * - Interrupts
     - ``ovlctl``, ``refuse``
     - ``cp_irq_raised``
   * - Statistics, events that meet in one cycle
     - ``review_stats``, ``ovlctl``, ``slotvd``
     - ``cp_log_overflow``
   * - SYN cookie, key slots and steps
     - ``cookie``, ``cookie_4state``
     - ``cp_cookie_syn_unkeyed``, ``cp_cookie_syn_slot0``,
       ``cp_cookie_syn_slot1``, ``cp_cookie_ack_valid_slot0``,
       ``cp_cookie_ack_valid_slot1``, ``cp_cookie_ack_valid_step_before``,
       ``cp_cookie_ack_stale_slot0``, ``cp_cookie_ack_stale_slot1``,
       ``cp_cookie_ack_bad_slot0``, ``cp_cookie_ack_bad_slot1``,
       ``cp_cookie_ack_unkeyed_slot``, ``cp_cookie_apply_with_op``
   * - Generated frames
     - ``resp``, ``resp_4state``
     - ``cp_resp_cookie``, ``cp_resp_syn``, ``cp_resp_rst_reply``,
       ``cp_resp_rst_fwd``, ``cp_resp_estab_ack``,
       ``cp_resp_estab_window``, ``cp_resp_ipv6_two_tags``,
       ``cp_resp_wscale_option``, ``cp_resp_two_beats``,
       ``cp_resp_tcp_checksum_zero``, ``cp_resp_request_held``
   * - SYN proxy exchange, rows P1 to P12 and the cookie RST of row 9
     - ``ftab_smoke_full``, ``ftab_smoke_small``, ``tb_proxy``,
       ``tb_proxy_cookie``, ``tb_proxy_setup``, ``tb_proxy_modes``
     - ``cp_px_p1_miss``, ``cp_px_p1_closed``, ``cp_px_p2``,
       ``cp_px_p2_full``, ``cp_px_p3``, ``cp_px_p4``, ``cp_px_p5_resend``,
       ``cp_px_p5_held``, ``cp_px_p6``, ``cp_px_p7``, ``cp_px_p8``,
       ``cp_px_p9``, ``cp_px_p10``, ``cp_px_p11``, ``cp_px_p12_client``,
       ``cp_px_p12_server``, ``cp_px_row9_rst``
   * - Generated-frame queues, output merge and link meter
     - ``vdgen``, ``vdgen_builder``, ``tb_proxy``, ``tb_proxy_load``,
       ``tb_link_meter``, ``tb_byte_count``
     - ``cp_gen_push_both``, ``cp_gen_queue_full_drop``,
       ``cp_merge_start_one_beat``, ``cp_merge_start_two_beats``,
       ``cp_merge_defer_meter``, ``cp_merge_defer_line``,
       ``cp_merge_defer_open_frame``
   * - Translation rewrite
     - ``vdgen``, ``vdgen_builder``, ``tb_proxy``
     - ``cp_xlate_seq``, ``cp_xlate_ack``, ``cp_xlate_field_straddle``,
       ``cp_xlate_csum_straddle``

The corner cases that the requirements name are covered as follows: a SYN
on port 0 and its SYN+ACK on port 1 in adjacent slots by
``cp_ftab_syn_synack_adjacent``, expiry in the slot of a hit by
``cp_ftab_expire_between`` and ``cp_ftab_scan_before_hit``, a commit with
packets between phases by ``cp_commit_flip_inflight``, all candidate
buckets full under a SYN flood by ``cp_ftab_all_full``, and sequence
wraparound inside the window check by ``cp_tcp_seq_wrap``.

Design review rows
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 44 46

   * - Row
     - Tests
     - Cover points
   * - DR-1
     - ``review_dr1``, ``handshake``
     - ``cp_tcp_syn_sent_to_syn_recv``, ``cp_reason_fwd_rule``
   * - DR-2
     - ``review_dr2``, ``overlay``, ``ovlctl``
     - ``cp_ovl_multi_match``, ``cp_ovl_wins``, ``cp_ovl_loses``
   * - DR-3
     - ``review_window``, ``ftab`` (``host``)
     - ``cp_host_insert_done``
   * - DR-4
     - ``review_flush``, ``ftab`` (``flush``)
     - ``cp_slot_behind_flush``
   * - DR-5
     - ``commit``
     - ``cp_commit_flip_inflight``, ``cp_commit_old_epoch_ftab``
   * - DR-6
     - ``review_macerr``, ``parse`` (``late``)
     - ``cp_exc_mac_error``
   * - DR-7
     - ``review_reval``
     - ``cp_flow_revalidated``
   * - DR-8
     - ``refuse``, ``ovlctl``
     - ``cp_tbl_refused_commit``, ``cp_commit_behind_flush``
   * - DR-9
     - ``review_close``, ``handshake``
     - ``cp_tcp_closing_to_closed``, ``cp_tcp_closed_final_ack``
   * - DR-10
     - ``ftab`` (``adjacent``, ``bucket``), and synthesis of the flow
       table alone
     - ``cp_ftab_fwd_flow``, ``cp_ftab_fwd_bucket``,
       ``cp_ftab_fwd_two_ahead``
   * - DR-11
     - ``label`` (``disjoint``, ``wild``), ``label_model``
     - Covered by the label checker's own cover statements
   * - DR-12
     - ``ovlctl``, ``overlay``
     - ``cp_ovl_write_inflight``
   * - DR-13
     - ``model_placement``, ``review_fill``, ``flood``
     - ``cp_ftab_all_full``
   * - R2-1
     - ``model_placement``, ``ftab`` (``random``)
     - None, the hashes are checked against the model on every operation
   * - R2-2
     - ``review_window``
     - ``cp_host_insert_done``
   * - R2-3
     - ``review_reval``
     - ``cp_flow_revalidate_removed``, ``cp_reason_revalidate``
   * - R2-4
     - ``review_close``
     - ``cp_tcp_closed_restart``

Cover points
------------

The cover points are ``cover property`` statements in
``dv/coverage/ard_cover*.sv``, bound by ``dv/coverage/ard_cover_bind.sv``
into the unit that holds their signals. A point bound into a unit counts
in the unit test of that unit as well as at the top level. Each is
sampled on ``aclk`` and disabled in reset.

The frame builder's points read only its ports, because the tests of the
output merge build a stand-in builder of the same module name, and the
bind must build there too. Those tests must stay out of the merged data,
or the stand-in's frames would count for the builder.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Condition
   * - ``cp_exc_*`` (ten points)
     - A parser key of that exception class, from ``MAC_ERROR`` to ``LATE``
   * - ``cp_key_fragment``, ``cp_key_wscale``
     - A parsed key of a non-first fragment, and one with a valid
       window-scale option
   * - ``cp_keyq_depth8``, ``cp_keyq_both_depth8``
     - One key queue, and both at once, holding eight keys
   * - ``cp_keyq_park``, ``cp_keyq_overrun``
     - A key parked for a cycle at a full queue, and a key that found no room
   * - ``cp_slot_host_cmd``, ``cp_slot_host_held``
     - A host command taking a maintenance slot, and one held back by the
       one-in-sixteen limit
   * - ``cp_slot_behind_flush``
     - An operation taking its slot right behind a flush, with the new mark
   * - ``cp_commit_flip_inflight``
     - The epoch flips while packets are in the classification stages
   * - ``cp_commit_old_epoch_ftab``
     - A packet of the old epoch reaches the flow table after the flip
   * - ``cp_top_both_ports_out``, ``cp_top_log_with_traffic``
     - Both ports forwarding in one cycle, and a log beat beside traffic
   * - ``cp_ovl_write_inflight``
     - An overlay write applied while packets are in the overlay stages
   * - ``cp_ovl_multi_match``
     - A packet that matches more than one overlay rule
   * - ``cp_ovl_wins``, ``cp_ovl_loses``, ``cp_ovl_default``
     - Overlay and RFC both match and the overlay wins or loses, and a
       packet that matches neither
   * - ``cp_ftab_fwd_bucket``
     - The update stage takes a bucket written by the operation just ahead
   * - ``cp_ftab_fwd_flow``
     - The operation just ahead updated the same flow
   * - ``cp_ftab_fwd_two_ahead``
     - The entry comes from the write of the operation two ahead
   * - ``cp_ftab_syn_synack_adjacent``
     - A SYN+ACK on port 1 moves to SYN_RECV the entry that the SYN on
       port 0 created one slot earlier
   * - ``cp_ftab_all_full``, ``cp_ftab_insert_full``
     - A packet create, and a host insert, finding all four candidate
       buckets full
   * - ``cp_ftab_expired_match``
     - A packet whose key matches an entry that has outlived its timeout
       but is still stored
   * - ``cp_ftab_expire_between``
     - An entry live for the operation just ahead and expired for this one
   * - ``cp_ftab_scan_before_hit``
     - A packet hit in a bucket that a scanner step wrote one cycle earlier
   * - ``cp_tcp_*``
     - Each TCP transition of the state table, named from-state to
       to-state, a reset (``_reset``) removing the entry, a lone SYN
       restarting a CLOSED entry, a rejected packet, and an accepted
       segment whose sequence end wraps past zero
   * - ``cp_udp_new``, ``cp_udp_replied``, ``cp_icmp_new``,
       ``cp_icmp_replied``
     - Pseudo-state entries created, and moved to replied by the other side
   * - ``cp_flow_revalidated``, ``cp_flow_revalidate_removed``
     - A stale-generation entry revalidated, and one removed
   * - ``cp_host_insert_done``, ``cp_host_insert_exists``,
       ``cp_host_query_hit``, ``cp_host_query_miss``,
       ``cp_host_delete_hit``
     - Host flow commands and their status
   * - ``cp_reason_*`` (twelve points)
     - A packet leaving a delay line with that verdict reason, from
       ``FWD_RULE`` to ``DEFAULT``
   * - ``cp_log_overflow``, ``cp_log_backpressure``
     - A log record discarded, and the log stream held by its receiver
   * - ``cp_cnt_read_update_pending``
     - A counter read waiting for the updates queued before it
   * - ``cp_cnt_read_forwarded``, ``cp_cnt_update_forwarded``
     - A counter read, and an update, taking the count from an update
       still in the pipeline
   * - ``cp_cnt_sweep_with_update``
     - A packet counted while a counter sweep runs
   * - ``cp_tbl_refused_commit``, ``cp_tbl_refused_active``
     - A table write command refused only because a commit is pending, and
       one to the active bank
   * - ``cp_tbl_stall``
     - A table window write stalled by a running command
   * - ``cp_cmd_push_refused``, ``cp_cpl_full``, ``cp_cmd_held_cpl_full``
     - A push to a full command FIFO, a full completion FIFO, and a command
       waiting for room in it
   * - ``cp_cmd_error``
     - A completion with an error status
   * - ``cp_commit_behind_flush``, ``cp_commit_waits_reval``,
       ``cp_commit_waits_init``
     - A commit pending behind a flush, waiting for the previous
       revalidation sweep, and waiting for the init sweeps
   * - ``cp_axil_write_slverr``, ``cp_axil_read_slverr``, ``cp_irq_raised``
     - SLVERR on a write and on a read, and the interrupt output raised
   * - ``cp_cookie_syn_unkeyed``
     - A lone SYN reaches the cookie unit before any key is applied
   * - ``cp_cookie_syn_slot0``, ``cp_cookie_syn_slot1``
     - A cookie made for a lone SYN under the key of slot 0, and of slot 1
   * - ``cp_cookie_ack_valid_slot0``, ``cp_cookie_ack_valid_slot1``
     - A cookie ACK found valid, with the key bit naming slot 0, and slot 1
   * - ``cp_cookie_ack_valid_step_before``
     - A valid cookie ACK whose step is that of T - 1
   * - ``cp_cookie_ack_stale_slot0``, ``cp_cookie_ack_stale_slot1``
     - A cookie ACK whose key slot holds a key but whose step matches
       neither T nor T - 1, for each slot
   * - ``cp_cookie_ack_bad_slot0``, ``cp_cookie_ack_bad_slot1``
     - A cookie ACK with a matching step and a keyed slot whose check bits
       are wrong, for each slot
   * - ``cp_cookie_ack_unkeyed_slot``
     - A cookie ACK naming the slot without a key while the other has one
   * - ``cp_cookie_apply_with_op``
     - A key applied in the cycle of an operation
   * - ``cp_resp_cookie``, ``cp_resp_syn``, ``cp_resp_rst_reply``,
       ``cp_resp_rst_fwd``
     - The frame builder takes a request for a COOKIE frame back to C, a
       SYN onward to S, an RST back to C (P3, row 9) and an RST onward to C
       (P9)
   * - ``cp_resp_estab_ack``, ``cp_resp_estab_window``
     - The two frames of ESTAB, the ACK back to S and the window update
       onward to C
   * - ``cp_resp_ipv6_two_tags``, ``cp_resp_wscale_option``
     - A request of an IPv6 frame with two VLAN tags, and one whose options
       carry a window scale
   * - ``cp_resp_two_beats``
     - A frame of two beats taken by the output
   * - ``cp_resp_tcp_checksum_zero``
     - A built frame whose TCP checksum comes out as zero
   * - ``cp_resp_request_held``
     - A request held because the builder's pipeline and buffer are full
   * - ``cp_px_p1_miss``, ``cp_px_p1_closed``
     - A lone SYN under PROXY answered with a cookie on a miss, and on a
       CLOSED entry that it removes
   * - ``cp_px_p2``, ``cp_px_p2_full``
     - A valid cookie ACK that creates its entry, and one that finds the
       table full (COLLISION)
   * - ``cp_px_p3``, ``cp_px_p4``
     - An invalid cookie ACK under PROXY, and another TCP packet that
       misses under PROXY
   * - ``cp_px_p5_resend``, ``cp_px_p5_held``
     - A retransmitted cookie ACK in PROXY_SYN_SENT that sends the SYN to
       the server again, and one within PX_RESEND that does not
   * - ``cp_px_p6``, ``cp_px_p7``
     - The client's RST in PROXY_SYN_SENT, and any other client packet
       there
   * - ``cp_px_p8``, ``cp_px_p9``, ``cp_px_p10``
     - The server's SYN+ACK that establishes the entry, the server's RST,
       and any other server packet in PROXY_SYN_SENT
   * - ``cp_px_p11``
     - The server's SYN+ACK again on an established proxied entry
   * - ``cp_px_p12_client``, ``cp_px_p12_server``
     - A forwarded packet of a proxied entry with its acknowledgment
       (client) or sequence number (server) translated
   * - ``cp_px_row9_rst``
     - A cookie ACK with a valid cookie that misses under CREATE or CHECK
       and is answered with an RST
   * - ``cp_gen_push_both``, ``cp_gen_queue_full_drop``
     - Both ports' triggers push a frame to one output's queue in one
       cycle, and a frame dropped at a full queue
   * - ``cp_merge_start_one_beat``, ``cp_merge_start_two_beats``
     - The merge starts a generated frame of one beat, and of two
   * - ``cp_merge_defer_meter``
     - A generated frame waits with the line free because the link meter
       is at LINK_SLACK or above
   * - ``cp_merge_defer_line``
     - A generated frame waits with the meter below LINK_SLACK because a
       delay-line beat leaves within its length or a frame of the port is
       open
   * - ``cp_merge_defer_open_frame``
     - A generated frame waits in an idle cycle inside an open frame of
       the port
   * - ``cp_xlate_seq``, ``cp_xlate_ack``
     - A forwarded packet whose sequence number, and one whose
       acknowledgment number, is translated
   * - ``cp_xlate_field_straddle``, ``cp_xlate_csum_straddle``
     - A translated field, and a TCP checksum, whose bytes lie in two
       beats

Formal proofs
-------------

``make formal`` runs the proofs below, which the formal proofs document
describes. Each proved property also runs as a bound assertion in the
four-state test named in the last column.

.. list-table::
   :header-rows: 1
   :widths: 16 34 24 26

   * - Proof
     - Property
     - Kind
     - Four-state test
   * - ``ftab_forward``
     - The flow table's update stage sees every older write, with the
       window checks prepared from it (forwarding), at 1 table
     - bounded
     - ``formal_ftab_4state`` with the unit checker
   * - ``ftab_keep``
     - No key is held twice, and a host entry stays until a removing
       operation, at 1 table
     - bounded
     - ``formal_ftab_4state``
   * - ``ftab_forward7``
     - The same as ``ftab_forward`` for operations 6 and 7 cycles apart,
       with cycles 6 to 8 free of operations
     - bounded
     - ``formal_ftab_4state`` with the unit checker
   * - ``ftab_seq``
     - Every verdict, host result and statistics increment is that of a
       table that applies the operations one at a time, at 1 table
     - bounded
     - ``formal_ftab_4state``
   * - ``ftab_seq7``
     - The same for operations 6 and 7 cycles apart, with cycles 5 to 8
       free of operations
     - bounded
     - ``formal_ftab_4state``
   * - ``ftab_reach``
     - The harness reaches a packet hit whose result leaves in cycle 18
     - cover
     - none
   * - ``ftab_epoch``
     - The flow table decides with the policy state of each operation's own
       epoch, at 4 tables
     - unbounded (k-induction, k = 7)
     - ``formal_ftab_4state`` with the unit checker
   * - ``epoch``
     - Every label and RFC read of a packet is of the bank of its epoch
     - unbounded (PDR)
     - ``formal_top_4state``
   * - ``vline``
     - Every beat leaves exactly L cycles after it entered, unchanged
       unless translated, with generated frames offered at any time
     - unbounded (k-induction, k = 4)
     - ``formal_verdict_4state``
   * - ``vring``
     - A first beat looks up the whole verdict written for its packet and
       leaves with it, in order
     - unbounded (k-induction, k = 2)
     - ``formal_verdict_4state``
   * - ``vmerge``
     - A delay-line beat is sent exactly when forwarded and never beside a
       generated beat, and a generated frame starts only outside every
       frame of the port and leaves whole
     - unbounded (k-induction, k = 4)
     - ``formal_verdict_4state``, ``formal_vdgen_4state``
   * - ``vmerge_reach``
     - The merge harness reaches a two-beat generated frame and a
       generated beat right after a forwarded frame
     - cover
     - none
   * - ``vxlate``
     - A sent beat differs from the beat read from the line only in the
       translated field and the TCP checksum of a forwarded packet whose
       verdict has XLATE set
     - unbounded (k-induction, k = 5)
     - ``formal_verdict_4state``, ``formal_vdgen_4state``
   * - ``fifo_flops``, ``fifo_ram``
     - A FIFO neither loses, repeats nor reorders a word
     - unbounded (PDR)
     - ``formal_fifo_4state``

The proofs with the SYN proxy (``ftab_proxy_p2``, ``ftab_codes``,
``ftab_seq_proxy``, ``ftab_reach_proxy`` and ``ftab_forward_proxy``) run
the same checkers as ``ftab_seq`` and ``ftab_forward`` with the proxy
harness. The formal proofs document gives every depth, the operations
that each depth reaches and the result and time of each run.
