#!/usr/bin/env python3
"""UDP flows of two create rules, for the flush of one of them.

review_flush_open.pcap opens 64 flows under rule 17 (clients in 10.44/16)
and 16 under rule 18 (clients in 10.45/16). review_flush_reply.pcap holds
one server reply to each of them, in a shuffled order, and
review_flush_new.pcap opens 16 more flows under rule 17. The replies are
left unmarked, because their reason depends on when the flush takes effect
and the test decides it. review_flush_final.pcap answers every flow once
more after the flush has completed.
"""

import random

from scapy.all import UDP, Raw

from tbcase import FWD_FLOW, NO_ENTRY, ether, frame_bytes, ip_layer
from tbcase import output_dir, write_pcap

SERVER = "192.0.2.44"
FLUSHED = 64
KEPT = 16
NEW = 16


def udp(port, src, dst, sport, dport, expect=None):
    return frame_bytes(ether(port) / ip_layer(src, dst, expect) /
                       UDP(sport=sport, dport=dport) / Raw(bytes(20)))


def build():
    pick = random.Random(17)
    clients = [("10.44.%d.%d" % (i // 200, 1 + i % 200), 20000 + i)
               for i in range(FLUSHED)]
    clients += [("10.45.0.%d" % (1 + i), 30000 + i) for i in range(KEPT)]
    fresh = [("10.44.9.%d" % (1 + i), 40000 + i) for i in range(NEW)]

    opening = [udp(0, addr, SERVER, port, 53, FWD_FLOW)
               for addr, port in clients]
    replies = [udp(1, SERVER, addr, 53, port) for addr, port in clients]
    pick.shuffle(replies)
    new = [udp(0, addr, SERVER, port, 53, FWD_FLOW) for addr, port in fresh]
    final = [udp(1, SERVER, addr, 53, port,
                 NO_ENTRY if index < FLUSHED else FWD_FLOW)
             for index, (addr, port) in enumerate(clients + fresh)]
    return opening, replies, new, final


if __name__ == "__main__":
    folder = output_dir()
    opening, replies, new, final = build()
    write_pcap(folder, "review_flush_open.pcap", opening)
    write_pcap(folder, "review_flush_reply.pcap", replies)
    write_pcap(folder, "review_flush_new.pcap", new)
    write_pcap(folder, "review_flush_final.pcap", final)
