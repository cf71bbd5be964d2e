#!/usr/bin/env python3
"""UDP, ICMP echo and ICMPv6 echo exchanges for their pseudo-states.

review_pseudo_a.pcap holds the requests and review_pseudo_b.pcap the
replies, so that the test can query each entry in between. Expected
reasons refer to review_pseudo.rules.
"""

from scapy.all import ICMP, UDP, ICMPv6EchoReply, ICMPv6EchoRequest, Raw

from tbcase import FWD_FLOW, NO_ENTRY, ether, frame_bytes, ip_layer
from tbcase import output_dir, write_pcap


def udp(port, src, dst, sport, dport, size, expect=None):
    return frame_bytes(ether(port) / ip_layer(src, dst, expect) /
                       UDP(sport=sport, dport=dport) / Raw(bytes(size)))


def echo(port, src, dst, ident, reply, expect=None):
    if ":" in src:
        message = (ICMPv6EchoReply if reply else ICMPv6EchoRequest)(
            id=ident, seq=1)
    else:
        message = ICMP(type=0 if reply else 8, id=ident, seq=1)
    return frame_bytes(ether(port) / ip_layer(src, dst, expect) / message /
                       Raw(bytes(24)))


def build():
    # Send the requests, the UDP one twice, and packets from the far side
    # that no request opened
    requests = [
        udp(0, "10.55.0.1", "192.0.2.55", 5000, 53, 32, FWD_FLOW),
        udp(0, "10.55.0.1", "192.0.2.55", 5000, 53, 32, FWD_FLOW),
        echo(0, "10.55.0.2", "192.0.2.55", 0x1234, False, FWD_FLOW),
        echo(0, "2001:db8:55::2", "2001:db8:550::1", 0x4321, False,
             FWD_FLOW),
        udp(1, "192.0.2.55", "10.55.0.9", 53, 5000, 32, NO_ENTRY),
        echo(1, "192.0.2.55", "10.55.0.2", 0x9999, True, NO_ENTRY),
    ]

    # Answer each request, then send the UDP client once more
    replies = [
        udp(1, "192.0.2.55", "10.55.0.1", 53, 5000, 80, FWD_FLOW),
        echo(1, "192.0.2.55", "10.55.0.2", 0x1234, True, FWD_FLOW),
        echo(1, "2001:db8:550::1", "2001:db8:55::2", 0x4321, True,
             FWD_FLOW),
        udp(0, "10.55.0.1", "192.0.2.55", 5000, 53, 32, FWD_FLOW),
    ]
    return requests, replies


if __name__ == "__main__":
    folder = output_dir()
    requests, replies = build()
    write_pcap(folder, "review_pseudo_a.pcap", requests)
    write_pcap(folder, "review_pseudo_b.pcap", replies)
