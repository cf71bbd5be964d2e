Design review
=============

The architecture was reviewed before any RTL was written. The reviewers
had only the requirements and the plan, and they reported only faults
they could show with a failing case. Each row below gives that case,
its severity, the fix now in the design, and the test or run that covers
it. The rows marked R2 come from a second reading of the plan against
the requirements, in which nothing was run, and the RV rows from
readings of the RTL against the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A create rule opens a flow on port 0, but the SYN+ACK on port 1
       matches a stateless allow rule and skips the flow table. The entry
       stays in SYN_SENT and the client's ACK and data are dropped.
     - high
     - Allow-rule packets look the flow up too. A live hit runs the state
       machine and updates the entry, and the verdict stays forward.
     - ``tb-review-dr1``
   * - DR-2
     - Overlay slot 3 (priority 200) and slot 9 (priority 5) both match.
       Lowest-slot encoding picks slot 3, which loses to RFC rule 100,
       although slot 9 ranks first.
     - high
     - The overlay winner is the smallest (priority, slot), and the
       combined rule list has one total order that the model walks.
     - ``tb-review-dr2``; ``test-ovlctl`` (minimum over (priority, slot) against a linear search)
   * - DR-3
     - A host insert in ESTABLISHED carries no sequence data, so the
       first segment fails the window check and every segment is dropped.
     - high
     - Per-side unknown bit, set by host inserts. The first packet from a
       side fills its record.
     - ``tb-review-window``
   * - DR-4
     - A flush of rule 17 removes flows in the buckets the scanner reaches
       first while others keep forwarding, so the outcome depends on the
       hash and cannot be predicted.
     - high
     - A flush mark per entry, flipped in the request's slot. Every
       operation treats old-mark entries of the rule as not live, and the
       scanner only reclaims them.
     - ``tb-review-flush``; ``test-ftab-unit`` (sequence ``flush``)
   * - DR-5
     - A packet stamped with the old epoch reaches the flow table after a
       commit and meets the new generation and policy-valid bit.
     - high
     - Policy-valid bit and generation are per bank and selected by the
       stamped epoch. A commit completes only after every operation of
       the old bank has left the flow-table update stage.
     - ``tb-commit`` (each packet wholly under one policy); ``test-ftab-unit`` (generations of both banks with epoch flips)
   * - DR-6
     - A one-beat ACK with a bit error that reads as RST+ACK, flagged by
       the MAC on its only beat, deletes a live flow.
     - high
     - A frame whose erroneous last beat arrives by cycle n + 15 gets the
       MAC_ERROR class and no flow access.
     - ``tb-review-macerr``; ``test-parse`` (MAC error at and after cycle n + 15)
   * - DR-7
     - After a revalidating commit, every host-inserted session under a
       check rule is removed, because revalidation demands a create rule.
     - high
     - Host-inserted entries revalidate with a create or a check rule.
     - ``tb-review-reval``
   * - DR-8
     - A table write posted after a commit command, while the commit waits
       behind a flush, lands in the bank that the commit then makes live.
     - high
     - Table writes are refused with SLVERR from the commit's push to its
       completion, with a commit-pending status bit.
     - ``tb-review-reval``; ``tb-refuse``
   * - DR-9
     - In a simultaneous close the entry is removed at the first ACK after
       both FINs, so the other side's final ACK and a retransmitted FIN
       are dropped.
     - medium
     - Once both FINs are acknowledged the entry enters CLOSED with its
       own timeout and still passes in-window packets.
     - ``tb-review-close``
   * - DR-10
     - The flow-table update loop with a signed three-operand compare, way
       selection and the placement minimum needs 2.25 to 2.95 ns against
       a 2.22 ns period.
     - high
     - No arithmetic in the loop. Compares against the stored value and
       the candidate from the operation ahead are made before the loop,
       and live bits and counts are carried.
     - ``make synth``, in which the flow table's update loop holds the
       least margin of the design, +70.5 ps, and ``make syn-ftab``, which
       meets with +91.9 ps
       (figures in the README)
   * - DR-11
     - 2,048 disjoint source prefixes without a wildcard need 2,049
       classes with "no prefix", one more than 11 bits hold.
     - medium
     - An 11-bit label plus an uncovered bit that forces no match. The
       wildcard counts as the /0 prefix.
     - ``test-label`` (disjoint prefix sets without a wildcard, 2,048 prefixes)
   * - DR-12
     - One overlay version covering a whole one-cycle overlay pass needs
       about 3.6 ns.
     - low
     - Overlay writes are staggered through the overlay stages.
     - ``test-ovlctl`` (staggered write checked slot by slot); ``tb-overlay``
   * - DR-13
     - Two tables of 4K buckets by 4 ways with emptier-bucket inserts fail
       far more than 1 in 1,000 inserts at 85 % occupancy, because both
       candidates are full with probability 0.16 or more.
     - high
     - Four tables of 1K buckets by 8 ways with the same 32K entries,
       insert into the candidate with the fewest live entries.
     - ``make model-placement``: 1.76 in 10,000 inserts at 85 % occupancy, against 3,069 in 10,000 for two tables of 4K buckets by 4 ways over the same keys; ``make tb-churn`` on the RTL: 11 of 100,000 inserts at 85 % (1.10 in 10,000), equal to the model
   * - R2-1
     - Two CRC-32 hashes that differ only in salt differ by a constant XOR,
       so tables 2 and 3 repeat the collisions of tables 0 and 1 and the
       four choices shrink to two. Keys that collide everywhere keep
       colliding under every salt.
     - high
     - The second hash uses CRC-32C, and each salt is added with carries
       rather than XORed.
     - ``make model-placement`` with the CRC-32 and CRC-32C hashes; a crafted all-table collision under a salt change is not tested, and the salts are now locked after the first command
   * - R2-2
     - A host-inserted TCP flow that negotiated window scale 7 has no scale
       in the block, so a window field of 512 is read as 512 bytes and
       in-window segments beyond it are dropped.
     - high
     - Host inserts set the scale of both sides to 14, the largest legal
       value.
     - ``tb-review-window``
   * - R2-3
     - After a revalidating commit that denies a client, the deny row says
       "entry untouched", so the entry stays live and every server packet
       under a check rule keeps it alive.
     - high
     - Stale-generation handling comes before the rule rows. An
       originator packet that fails revalidation removes the entry under
       any action, and a responder packet never refreshes a stale entry.
     - ``tb-review-reval``
   * - R2-4
     - A client reconnects from the same port at once after a close. The
       CLOSED entry is a hit, so the lone SYN does not fit the state and
       is dropped, and SYN retries could keep refreshing the old entry.
     - medium
     - A lone SYN under a create rule restarts a CLOSED entry in place as
       SYN_SENT, and a dropped packet never refreshes an entry.
     - ``tb-review-close``
   * - RV-1
     - A salt register written while the flow table holds entries moves
       every key to other buckets. A later insert or create of a live key
       misses and places a second copy, and two operations of one key on
       either side of the write can do the same with an empty table.
     - medium
     - The salts can be written only until the first command push after
       reset, when the table is still empty. Later writes are refused.
     - ``test-ovlctl`` (salt write refused after a command)
   * - RV-2
     - Two expired entries sit in the buckets of one scan index, and one
       scanner step reclaims both. REMOVE grows by 1 instead of 2,
       because the flow table reported one pulse per operation.
     - medium
     - Each unit reports a count per statistic and cycle, and the control
       block adds all three sources. The flow table counts every way
       that a scanner step reclaims (0 to 32), in its output stages.
     - ``test-review_stats``; the flow-table checker asserts that
       REMOVE counts every entry that the RAM writes clear, run by
       ``test-ftab-unit``
   * - RV-3
     - Both ports discard a log record in every cycle of a burst longer
       than 7 cycles (denied single-beat frames above line rate, log
       stores full). LOG_DROP falls short by the cycles beyond 7, because
       the discards went through a queue of 7 pending pulses.
     - medium
     - The log reports 0, 1 or 2 discards per cycle, and the statistic
       adds them. The queue is gone.
     - ``test-review_stats``; ``test-slotvd`` (both ports discarding
       in the same cycles), where the verdict unit's checker asserts that
       each cycle's discards are counted in the next cycle
   * - RV-4
     - Both ports discard a record in cycle t, and a clear of LOG_DROP
       takes effect in the cycle that the second, queued discard reached
       the counter. LOG_DROP reads 1 after the clear although both
       discards came before it.
     - low
     - As for RV-3. A clear keeps only the events of its own cycle.
     - The verdict and control checkers (the clear rule and the
       one-cycle count), run by ``test-slotvd``, ``test-ovlctl`` and the
       top-level tests
   * - RV-5
     - A frame of 16 MiB or more wraps the 24-bit per-packet byte count,
       so its rule's byte counter is short by a multiple of 16 MiB.
     - low
     - The per-packet count is 32 bits wide, as wide as the low half of
       the byte counter, and the specification states the modulo 2^32
       rule.
     - ``test-tb_bigframe`` (on each port a frame of 2^24 + 1 to
       2^24 + 63 bytes to an allow rule and one to a deny rule, amid
       other traffic, with both rules' byte counters equal to the
       model's and to the lengths sent). Frames of 4 GiB or more are
       not run
   * - RV-6
     - ``m_axis_log_tready`` is held low from before the first drop, and
       each port then delivers 17 records once the log is released. A
       record left the metadata FIFO when the reader moved it to the
       output queue, so the record waiting at the output was held beyond
       the 16 of the store.
     - low
     - Each port counts a record from its acceptance at the packet's
       first beat until its last beat is taken from the log stream, and
       accepts a record only while it holds fewer than 16. The reader
       and the output queue are unchanged, so records leave as fast as
       before.
     - ``test-review_stats`` (exactly 16 records per port with the log
       stalled); the verdict checker asserts that no port holds more than
       16 records, run by ``test-slotvd`` and the top-level tests
   * - RV-7
     - A SYN+ACK updates an entry at time 0xFFFFFFFF us, and the
       originator's next packet arrives one microsecond later, at time 0.
       The precomputed margin of the timeout for the next microsecond took
       that time as 2^32, so the entry read as expired, the packet missed
       and its key was placed a second time.
     - high
     - The next-microsecond margin is taken from a time of zero when the
       time is at its last value, as the compare after it does.
     - ``make formal-ftab_keep`` (key uniqueness, which found the case)
       and ``test-ftab_wrap``, which sends the SYN+ACK in the last port
       slot before the time wraps and the originator's ACK in the first
       slot after it, with more pairs up to 33 cycles apart
   * - RV-8
     - A read command past the end of a table (TBL_ADDR 65,536 on phase
       1) is refused with SLVERR. The model cleared the staging words
       before it refused the read, the design kept them, and the
       interface did not say which.
     - low
     - A refused command leaves the staging words as they were. The
       interface says so, and the model follows it.
     - ``test-review_tblread``
   * - RV-9
     - A FLOW_INSERT with a timeout of 999 us is refused with BAD_CMD.
       Its completion carried rule 0 in word 3, while the interface's
       insert rule gives NONE, because a second sentence gave zero words
       to every BAD_CMD completion.
     - low
     - Every insert completion carries rule NONE, refused or not. The
       interface says so, and gives zero words to COMMIT, FLOW_FLUSH,
       CNT_CLEAR and unknown opcodes.
     - ``test-review_cplwords``

SYN proxy
---------

The SYN proxy section of the specification was reviewed in the same way
by a reviewer who had no part in it. The latency, descriptor FIFO depth
and entry width that the reviewer recomputed were found sound.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SP-1
     - A commit turns a proxied flow's rule into ALLOW in PROXY_SYN_SENT.
       The client's duplicate ACK is forwarded raw under the allow row
       after its descriptor was written, so the next SYN of that port pops
       the wrong descriptor and every later generated frame carries the
       wrong Ethernet header.
     - high
     - The proxy rows decide for PXY entries under every action but DENY,
       so a consumed packet is always dropped, and DENY writes no
       descriptor. The verdict port pops on the mark, and checkers assert
       that the mark implies a drop.
     - ``test-tb_proxy_modes`` (PROXY turned into ALLOW in
       PROXY_SYN_SENT: the duplicate ACK dropped, the server's SYN+ACK
       answered, data translated, a new SYN forwarded raw, every later
       generated frame compared byte by byte)
   * - SP-2
     - A revalidating commit for an unrelated rule removes every proxied
       connection at its next client segment, because revalidation takes
       only CREATE.
     - high
     - PROXY counts as a create action for revalidation, and an entry
       revalidated under CREATE or PROXY keeps its proxy fields.
     - ``test-tb_proxy_modes`` (revalidating commits under PROXY and
       under CREATE with a proxied flow live, its data translated after
       each)
   * - SP-3
     - A key rotation shortly after the client's SYN, a lost ACK or a
       commit from PROXY to CREATE makes the cookie ACK fail, and the
       client waits on a zero window for ever.
     - high
     - Two key slots with a key bit in the cookie, keys applied whole,
       PROXY as DENY until a key is applied, and an RST to the client,
       under a rate register, for a failing cookie ACK and for a valid
       one that misses under CREATE or CHECK.
     - ``test-tb_proxy_cookie`` (one and two rotations, PROXY before any
       key, RST gap, valid cookie under CHECK) and ``test-tb_proxy_modes``
       (PROXY turned into CREATE after the cookie)
   * - SP-4
     - A client completes a handshake to a silent server port and then
       sends 148.8 Mpps of that flow. Each segment re-sends the SYN, the
       output's queue stays full and no other handshake through it
       completes.
     - high
     - Only a retransmitted cookie ACK re-sends the SYN, at most once per
       PX_RESEND from the send time kept in the entry. Other client
       packets in PROXY_SYN_SENT are dropped, and the client's RST
       removes the entry.
     - ``test-tb_proxy_setup`` (240 segments at line rate re-send the
       SYN once, a second handshake completes, the client's RST removes
       the entry)
   * - SP-5
     - A host insert in ESTABLISHED on a live proxied connection rewrites
       it as a plain host entry, so the delta is lost and the server's
       segments leave untranslated.
     - high
     - An insert that finds a PXY entry changes only state, timeout, rule
       and host bit.
     - ``test-tb_proxy_modes`` (insert with EXISTS, data translated both
       ways after it, and an insert in PROXY_SYN_SENT refused)
   * - SP-6
     - A client reconnecting from the same port while its entry is CLOSED
       has its SYN rejected under PROXY.
     - medium
     - Under PROXY such a SYN removes the CLOSED entry and gets a cookie.
     - ``test-tb_proxy_modes`` (close in four steps, then a new exchange
       from the same port)
   * - SP-7
     - The window update to the client copies the server's unscaled
       SYN+ACK window, which the client scales by the advertised scale,
       so it overruns the server's real window.
     - medium
     - The window update carries the server's window shifted right by the
       advertised scale.
     - ``test-tb_proxy`` (every exchange, with and without the client's
       window-scale option)
   * - SP-8
     - A retransmitted SYN+ACK from the server re-sends only the ACK to
       the server, so a dropped window update leaves the client waiting
       on its persist timer.
     - medium
     - A retransmitted SYN+ACK re-sends both frames.
     - ``test-tb_proxy`` (a retransmitted SYN+ACK on four flows)
   * - SP-9
     - The server's SYN+ACK sets the delta from the stored cookie, and a
       client packet in the adjacent slot needs ack + delta in its window
       checks, on paths that already miss timing in the flow table.
     - medium
     - The cookie is read from the entry, at least L cycles old, so the
       delta is formed before the update loop as a candidate of the
       operation ahead.
     - ``test-tb_proxy`` (client data in the slot right after the
       server's SYN+ACK on four flows)
